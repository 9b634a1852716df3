// CRC-32 testbench against zlib vectors

module tb_klt_crc32;

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned LATENCY = 2;

  logic clk;
  logic rst;
  logic valid;
  logic start;
  logic [127:0] data;
  logic [4:0] bytes;
  logic [31:0] crc;
  logic [31:0] presented;
  logic [LATENCY-1:0] valid_delay;
  logic [LATENCY-1:0][31:0] expected_delay;
  int words;
  int checked;
  int errors;

  klt_crc32 u_dut (
      .clk  (clk),
      .rst  (rst),
      .valid(valid),
      .start(start),
      .data (data),
      .bytes(bytes),
      .crc  (crc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Compare once the word has passed the pipeline
  always @(posedge clk) begin
    valid_delay <= {valid_delay[LATENCY-2:0], valid && !rst};
    expected_delay <= {expected_delay[LATENCY-2:0], presented};
  end

  initial
    forever begin
      @(negedge clk);
      if (valid_delay[LATENCY-1]) begin
        if (crc !== expected_delay[LATENCY-1]) begin
          $error("word %0d: crc %h, expected %h", checked, crc, expected_delay[LATENCY-1]);
          errors++;
        end
        checked++;
      end
    end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  initial begin
    string path;
    int file;
    int fields;
    int word_start;
    logic [4:0] word_bytes;
    logic [127:0] word_data;
    logic [31:0] expected;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = -1;
    if (!$value$plusargs("vectors=%s", path)) path = "build/vectors/common/crc32.txt";
    $display("CRC-32 test, seed %0d, vectors %s", seed, path);
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);

    rst = 1'b1;
    valid = 1'b0;
    start = 1'b0;
    data = '0;
    bytes = '0;
    words = 0;
    checked = 0;
    errors = 0;
    presented = '0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    // Present words back to back with random gaps
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%d %d %h %h\n", word_start, word_bytes, word_data, expected);
      if (fields != 4) begin
        if (fields <= 0 && $feof(file)) break;
        $fatal(1, "bad vector line after word %0d", words);
      end
      @(negedge clk);
      while ($urandom_range(
          3
      ) == 0) begin
        valid = 1'b0;
        data  = 'x;
        @(negedge clk);
      end
      valid = 1'b1;
      start = (word_start != 0);
      data = word_data;
      bytes = word_bytes;
      presented = expected;
      words++;
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (LATENCY + 1) @(negedge clk);
    $fclose(file);

    if (words == 0) $fatal(1, "no vectors read");
    if (checked != words) $fatal(1, "%0d words presented, %0d checked", words, checked);
    if (errors != 0) $fatal(1, "%0d of %0d words wrong", errors, words);
    $display("%0d words checked against zlib", checked);
    $display("PASS");
    $finish;
  end

endmodule
