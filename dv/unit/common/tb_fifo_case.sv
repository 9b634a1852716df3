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
            if (head.flips < 2 && rdata !== head.data) begin
              $error("FIFO %0dx%0d: word %0d is %h, expected %h", DEPTH, WIDTH, popped, rdata,
                     head.data);
              errors++;
            end
            popped++;
          end
          if (push && !full) begin
            model.push_back('{wdata, $countones(inject)});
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
    if (ECC && (corrected_seen == 0 || uncorrectable_seen == 0)) begin
      $error("FIFO %0dx%0d: %0d corrected and %0d uncorrectable seen", DEPTH, WIDTH,
             corrected_seen, uncorrectable_seen);
      errors++;
    end
    $display("FIFO %0dx%0d ECC %0d: %0d pushed, %0d popped, %0d corrected, %0d uncorrectable",
             DEPTH, WIDTH, ECC, pushed, popped, corrected_seen, uncorrectable_seen);
    done = 1'b1;
  end

endmodule
