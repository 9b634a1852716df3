// Pixel-pair stream driver and expecter

module klt_tb_stream #(
    parameter int unsigned IN_LANE_W  = 12,
    parameter int unsigned OUT_LANE_W = 20,
    parameter int unsigned MAX_PAIRS  = 4096
) (
    input logic          clk,
    input logic          rst,
          klt_pix_if.src source,
          klt_pix_if.snk sink
);

  typedef struct packed {
    logic sof;
    logic eol;
    logic [1:0][OUT_LANE_W-1:0] data;
  } expect_t;

  logic [2*IN_LANE_W-1:0] stimulus[MAX_PAIRS];
  logic [2*OUT_LANE_W-1:0] response[MAX_PAIRS];
  expect_t expected[$];
  int pairs = 0;
  int row_pairs = 1;

  // Knobs and counts, read and set by the testbench
  int ready_percent = 100;
  int gap_percent = 0;
  bit compare_enable = 1'b1;
  int errors = 0;
  int seen_pairs = 0;
  int stalls = 0;
  int taken = 0;

  // Load a frame's input and expected pairs
  task automatic load(string input_file, string output_file, int width, int height);
    pairs = width * height / 2;
    row_pairs = width / 2;
    if (pairs > MAX_PAIRS) $fatal(1, "frame of %0d pairs, more than %0d", pairs, MAX_PAIRS);
    $readmemh(input_file, stimulus, 0, pairs - 1);
    $readmemh(output_file, response, 0, pairs - 1);
  endtask

  function automatic int pending();
    return expected.size();
  endfunction

  function automatic void drop_expected();
    expected.delete();
  endfunction

  // Queue the expected pairs of the loaded frame
  function automatic void expect_frame();
    for (int pair = 0; pair < pairs; pair++) begin
      expect_t want;
      want.sof  = (pair == 0);
      want.eol  = ((pair % row_pairs) == row_pairs - 1);
      want.data = response[pair];
      expected.push_back(want);
    end
  endfunction

  // Put one pair on the input without waiting
  function automatic void present(int pair);
    source.valid = 1'b1;
    source.sof   = (pair == 0);
    source.eol   = ((pair % row_pairs) == row_pairs - 1);
    source.data  = stimulus[pair];
  endfunction

  // Wait for the presented pair to be taken, then drop valid
  task automatic wait_taken();
    bit done;
    do begin
      @(negedge clk);
      done = source.ready;
      @(posedge clk);
    end while (!done);
    #1 source.valid = 1'b0;
  endtask

  // Drive pairs first to last - 1 with random gaps
  task automatic drive(int first, int last);
    for (int pair = first; pair < last; pair++) begin
      bit done;
      while ($urandom_range(99) < gap_percent) @(posedge clk);

      // Present at the falling edge and hold until a rising edge takes the pair
      @(negedge clk);
      present(pair);
      do begin
        done = source.ready;
        @(posedge clk);
        if (!done) @(negedge clk);
      end while (!done);
      #1 source.valid = 1'b0;
    end
  endtask

  // Apply random output backpressure
  always @(posedge clk) begin
    sink.ready <= ($urandom_range(99) < ready_percent);
  end

  // Count input stalls after the first pair taken
  always @(posedge clk) begin
    if (!rst) begin
      stalls += (source.valid && !source.ready && taken != 0);
      taken += (source.valid && source.ready);
    end
  end

  // Compare every output pair
  always @(posedge clk) begin
    if (!rst && sink.valid && sink.ready && compare_enable) begin
      seen_pairs++;
      if (expected.size() == 0) begin
        $error("unexpected pair %h", sink.data);
        errors++;
      end else begin
        expect_t want;
        want = expected.pop_front();
        if (want.data !== sink.data || want.sof !== sink.sof || want.eol !== sink.eol) begin
          $error("pair %0d: got %h sof %b eol %b, expected %h sof %b eol %b", seen_pairs,
                 sink.data, sink.sof, sink.eol, want.data, want.sof, want.eol);
          errors++;
        end
      end
    end
  end

endmodule
