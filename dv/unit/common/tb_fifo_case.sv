// FIFO test case for one configuration

module tb_fifo_case #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32,
    parameter bit          ECC   = 1'b1,
    parameter int unsigned WORDS = 4000
) (
    input  logic clk,
    input  logic rst,
    output logic done,
    output int   errors
);

  localparam int unsigned CODE_W = WIDTH + (ECC ? 8 : 0);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam bit PAIRED = DEPTH * CODE_W > 4096;
  // Longest run of empty cycles with an entry held
  localparam int unsigned EMPTY_LIMIT = PAIRED ? 0 : 3;

  logic clear;
  logic push;
  logic [WIDTH-1:0] wdata;
  logic [CODE_W-1:0] inject;
  logic full;
  logic pop;
  logic [WIDTH-1:0] rdata;
  logic empty;
  logic [COUNT_W-1:0] count;
  logic corrected;
  logic uncorrectable;

  klt_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ECC  (ECC)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .push         (push),
      .wdata        (wdata),
      .inject       (inject),
      .full         (full),
      .pop          (pop),
      .rdata        (rdata),
      .empty        (empty),
      .count        (count),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  typedef struct {
    logic [WIDTH-1:0] data;
    int               flips;
    logic             reported;
  } entry_t;

  entry_t model[$];
  int pushed;
  int popped;
  int corrected_seen;
  int uncorrectable_seen;
  int corrected_expected;
  int uncorrectable_expected;
  int push_pct;
  int pop_pct;
  int empty_run;
  int empty_run_max;
  int starved;
  logic full_rate;
  logic read_flight;
  logic read_issue;
  logic pair_pending;
  int flip_at[int];

  // Watch the RAM read for the clear cases
  if (PAIRED) begin : g_pair_watch
    assign read_flight  = u_dut.g_pair.u_pair.read_flight;
    assign read_issue   = u_dut.g_pair.u_pair.read_issue;
    assign pair_pending = u_dut.g_pair.u_pair.pending_valid;
  end else begin : g_flop_watch
    assign read_flight  = u_dut.g_flops.read_valid;
    assign read_issue   = u_dut.g_flops.read_issue;
    assign pair_pending = 1'b0;
  end

  // Check outputs against the model, then update it
  initial
    forever begin
      @(negedge clk);
      if (!rst) begin
        if (count !== COUNT_W'(model.size())) begin
          $error("FIFO %0dx%0d: count %0d, model %0d", DEPTH, WIDTH, count, model.size());
          errors++;
        end
        if (full !== (model.size() == DEPTH)) begin
          $error("FIFO %0dx%0d: full %b with %0d words", DEPTH, WIDTH, full, model.size());
          errors++;
        end
        if (!empty && model.size() == 0) begin
          $error("FIFO %0dx%0d: not empty with no words", DEPTH, WIDTH);
          errors++;
        end
        if (corrected) corrected_seen++;
        if (uncorrectable) uncorrectable_seen++;

        // Attach a code report to the head entry, once
        if (corrected || uncorrectable) begin
          if (model.size() == 0) begin
            $error("FIFO %0dx%0d: code report with no entry held", DEPTH, WIDTH);
            errors++;
          end else if (model[0].reported || corrected !== (model[0].flips == 1) ||
                       uncorrectable !== (model[0].flips == 2)) begin
            $error("FIFO %0dx%0d: report %b%b for word %0d with %0d flips", DEPTH, WIDTH,
                   corrected, uncorrectable, popped, model[0].flips);
            errors++;
          end else begin
            model[0].reported = 1'b1;
          end
        end

        // Time how long an entry waits while empty is shown
        if (empty && model.size() != 0) begin
          empty_run++;
          if (empty_run > empty_run_max) empty_run_max = empty_run;
          if (empty_run > EMPTY_LIMIT) begin
            $error("FIFO %0dx%0d: empty for %0d cycles with %0d words held", DEPTH, WIDTH,
                   empty_run, model.size());
            errors++;
          end
          if (full_rate) starved++;
        end else begin
          empty_run = 0;
        end
      end
    end

  initial
    forever begin
      @(posedge clk);
      if (!rst) begin
        if (clear) begin
          model.delete();
        end else begin
          if (pop && !empty) begin
            entry_t head;
            head = model.pop_front();
            if (ECC && (head.flips != 0) != head.reported) begin
              $error("FIFO %0dx%0d: word %0d with %0d flips popped, reported %b", DEPTH, WIDTH,
                     popped, head.flips, head.reported);
              errors++;
            end
            if (head.flips < 2 && rdata !== head.data) begin
              $error("FIFO %0dx%0d: word %0d is %h, expected %h", DEPTH, WIDTH, popped, rdata,
                     head.data);
              errors++;
            end
            popped++;
          end
          if (push && !full) begin
            model.push_back('{wdata, $countones(inject), 1'b0});
            pushed++;
            if ($countones(inject) == 1) corrected_expected++;
            if ($countones(inject) == 2) uncorrectable_expected++;
          end
        end
      end
    end

  // Drive random pushes and pops, never pushing into a full FIFO
  initial begin
    done = 1'b0;
    errors = 0;
    pushed = 0;
    popped = 0;
    corrected_seen = 0;
    uncorrectable_seen = 0;
    corrected_expected = 0;
    uncorrectable_expected = 0;
    clear = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    wdata = '0;
    inject = '0;
    empty_run = 0;
    empty_run_max = 0;
    starved = 0;
    full_rate = 1'b0;
    @(negedge rst);
    while (pushed < WORDS) begin
      @(negedge clk);
      if (pushed % 1000 < 500) begin
        push_pct = 70;
        pop_pct  = 40;
      end else begin
        push_pct = 40;
        pop_pct  = 80;
      end
      push   = !full && ($urandom_range(99) < push_pct);
      wdata  = WIDTH'({$urandom, $urandom});
      inject = '0;
      if (ECC && $urandom_range(19) == 0) begin
        inject = CODE_W'(1) << $urandom_range(CODE_W - 1);
        if ($urandom_range(1) == 0) inject ^= CODE_W'(1) << $urandom_range(CODE_W - 1);
      end
      pop   = !empty && ($urandom_range(99) < pop_pct);
      clear = ($urandom_range(2999) == 0);
    end
    @(negedge clk);
    push  = 1'b0;
    clear = 1'b0;
    repeat (DEPTH + 8) begin
      pop = !empty;
      @(negedge clk);
    end
    pop = 1'b0;
    if (model.size() != 0) begin
      $error("FIFO %0dx%0d: %0d words left", DEPTH, WIDTH, model.size());
      errors++;
    end

    // Push and pop in every cycle from empty, half full and full
    $display("FIFO %0dx%0d: full rate", DEPTH, WIDTH);
    full_rate_run(0, 3 * DEPTH + 200);
    drain();
    full_rate_run(DEPTH / 2, 3 * DEPTH + 200);
    drain();
    full_rate_run(DEPTH, 3 * DEPTH + 200);
    if (starved != 0) begin
      $error("FIFO %0dx%0d: %0d pops refused at full rate", DEPTH, WIDTH, starved);
      errors++;
    end

    // Drain from full at one pop per cycle
    full_rate = 1'b1;
    drain();
    full_rate = 1'b0;

    // Random pauses on both sides
    $display("FIFO %0dx%0d: random pauses", DEPTH, WIDTH);
    repeat (4 * DEPTH + 400) begin
      push  = !full && ($urandom_range(9) != 0);
      pop   = !empty && ($urandom_range(9) != 0);
      wdata = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
      @(negedge clk);
    end
    push = 1'b0;
    drain();

    // Fill to the full boundary and back to empty
    fill(DEPTH);
    drain();

    // Double and single flips at every entry position
    if (ECC) begin
      $display("FIFO %0dx%0d: flips at each entry position", DEPTH, WIDTH);
      for (int position = 0; position < 12; position++) begin
        flip_at.delete();
        flip_at[position] = 2;
        flip_at[position+1] = 1;
        flip_at[position+12] = 2;
        flip_at[position+25] = 2;
        fill(40);
        drain();
        flip_at.delete();
        flip_at[position]   = 2;
        flip_at[position+3] = 1;
        flip_at[position+6] = 2;
        for (int index = 0; index < 12; index++) begin
          push = 1'b1;
          inject = flip_mask(index);
          wdata = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
          pop = !empty;
          @(negedge clk);
        end
        push   = 1'b0;
        inject = '0;
        drain();
      end
      flip_at.delete();
    end

    // Clear with a read in flight, a read being issued or a pair waiting
    $display("FIFO %0dx%0d: clears", DEPTH, WIDTH);
    for (int kind = 0; kind < 3; kind++) begin
      if (PAIRED || kind < 2) begin
        for (int index = 0; index < 40; index++) flip_at[index] = ECC ? 2 : 0;
        fill(40);
        flip_at.delete();
        for (int wait_cycle = 0; wait_cycle < 200; wait_cycle++) begin
          if (kind == 0 ? read_flight : (kind == 1 ? read_issue : pair_pending)) break;
          pop  = !empty;
          push = !full && (kind == 2);
          @(negedge clk);
        end
        if (!(kind == 0 ? read_flight : (kind == 1 ? read_issue : pair_pending))) begin
          $error("FIFO %0dx%0d: clear case %0d never reached", DEPTH, WIDTH, kind);
          errors++;
        end
        clear = 1'b1;
        push  = 1'b1;
        pop   = 1'b0;
        @(negedge clk);
        clear = 1'b0;
        push  = 1'b0;
        repeat (6) begin
          if (!empty || count != '0 || corrected || uncorrectable) begin
            $error("FIFO %0dx%0d: clear case %0d left empty %b count %0d reports %b%b", DEPTH,
                   WIDTH, kind, empty, count, corrected, uncorrectable);
            errors++;
          end
          @(negedge clk);
        end
        fill(5);
        drain();
      end
    end
    $display("FIFO %0dx%0d: longest empty run with words held %0d cycles", DEPTH, WIDTH,
             empty_run_max);
    if (ECC && (corrected_seen == 0 || uncorrectable_seen == 0)) begin
      $error("FIFO %0dx%0d: %0d corrected and %0d uncorrectable seen", DEPTH, WIDTH,
             corrected_seen, uncorrectable_seen);
      errors++;
    end
    $display("FIFO %0dx%0d ECC %0d: %0d pushed, %0d popped, %0d corrected, %0d uncorrectable",
             DEPTH, WIDTH, ECC, pushed, popped, corrected_seen, uncorrectable_seen);
    done = 1'b1;
  end

  function automatic logic [CODE_W-1:0] flip_mask(int index);
    logic [CODE_W-1:0] mask;
    int first;
    mask = '0;
    if (flip_at.exists(index) && flip_at[index] != 0) begin
      first = $urandom_range(CODE_W - 1);
      mask[first] = 1'b1;
      if (flip_at[index] == 2) mask[(first+1+$urandom_range(CODE_W-2))%CODE_W] = 1'b1;
    end
    return mask;
  endfunction

  // Push words without pops until the FIFO holds the given number
  task automatic fill(int words);
    int index;
    index = 0;
    pop   = 1'b0;
    if (words > DEPTH) words = DEPTH;
    while (model.size() < words) begin
      push   = 1'b1;
      inject = flip_mask(index);
      wdata  = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
      index++;
      @(negedge clk);
    end
    push   = 1'b0;
    inject = '0;
  endtask

  task automatic drain();
    while (model.size() != 0) begin
      pop = !empty;
      @(negedge clk);
    end
    pop = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Fill to a level, then push and pop in every cycle
  task automatic full_rate_run(int level, int cycles);
    fill(level);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      full_rate = (cycle >= 2);
      push = !full;
      pop = !empty;
      wdata = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
      @(negedge clk);
    end
    full_rate = 1'b0;
    push = 1'b0;
    pop = 1'b0;
  endtask

endmodule
