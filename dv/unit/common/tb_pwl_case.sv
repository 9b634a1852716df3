// PWL evaluator test case for one configuration

module tb_pwl_case #(
    parameter int unsigned IN_W       = 12,
    parameter int unsigned OUT_W      = 20,
    parameter int unsigned SLOPE_FRAC = 8,
    parameter int unsigned SAMPLES    = 20000
) (
    input  logic clk,
    input  logic rst,
    output logic done,
    output int   errors
);

  localparam int unsigned KNEES = klt_pkg::PWL_KNEES;
  localparam int unsigned SLOPE_W = klt_pkg::PWL_SLOPE_W;
  localparam int unsigned LATENCY = 5;

  logic en;
  logic [IN_W-1:0] x;
  logic [KNEES-1:0][IN_W-1:0] knee_x;
  logic [KNEES-1:0][OUT_W-1:0] knee_y;
  logic [KNEES-1:0][SLOPE_W-1:0] slope;
  logic [OUT_W-1:0] y;
  logic [LATENCY-1:0][OUT_W-1:0] pipe;
  int filled;
  int checked;
  logic fresh;

  klt_pwl #(
      .IN_W      (IN_W),
      .OUT_W     (OUT_W),
      .SLOPE_W   (SLOPE_W),
      .SLOPE_FRAC(SLOPE_FRAC)
  ) u_dut (
      .clk   (clk),
      .en    (en),
      .x     (x),
      .knee_x(knee_x),
      .knee_y(knee_y),
      .slope (slope),
      .y     (y)
  );

  // Reference curve from its definition
  function automatic logic [OUT_W-1:0] curve(logic [IN_W-1:0] value);
    int segment;
    longint delta;
    longint result;
    segment = -1;
    for (int knee = 0; knee < KNEES; knee++) begin
      if (value >= knee_x[knee]) segment = knee;
    end
    if (segment < 0) return knee_y[0];
    delta = longint'(value) - longint'(knee_x[segment]);
    result = longint'(knee_y[segment]) +
        ((delta * longint'(slope[segment]) + (longint'(1) << (SLOPE_FRAC - 1))) >>> SLOPE_FRAC);
    if (result > (longint'(1) << OUT_W) - 1) result = (longint'(1) << OUT_W) - 1;
    return OUT_W'(result);
  endfunction

  // Random knees, ascending unless the curve tests the order rule
  task automatic new_curve(logic ascending);
    for (int knee = 0; knee < KNEES; knee++) begin
      knee_x[knee] = IN_W'($urandom);
      knee_y[knee] = OUT_W'($urandom);
      slope[knee]  = SLOPE_W'($urandom);
    end
    if (ascending) begin
      knee_x[0] = '0;
      for (int knee = 1; knee < KNEES; knee++) begin
        knee_x[knee] = knee_x[knee-1] + IN_W'($urandom_range(1 << (IN_W - 4)));
        if (knee_x[knee] < knee_x[knee-1]) knee_x[knee] = knee_x[knee-1];
      end
    end
  endtask

  // Compare each output as it leaves the pipeline
  always_ff @(posedge clk) fresh <= en;

  initial
    forever begin
      @(negedge clk);
      if (fresh && filled >= LATENCY) begin
        if (y !== pipe[LATENCY-1]) begin
          $error("PWL %0d to %0d: y %0d, expected %0d", IN_W, OUT_W, y, pipe[LATENCY-1]);
          errors++;
        end
        checked++;
      end
    end

  always @(posedge clk) begin
    if (en) begin
      pipe   <= {pipe[LATENCY-2:0], curve(x)};
      filled <= filled + 1;
    end
  end

  initial begin
    done = 1'b0;
    errors = 0;
    checked = 0;
    filled = 0;
    en = 1'b0;
    x = '0;
    new_curve(1'b1);
    @(negedge rst);
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      @(negedge clk);
      if (sample % 4000 == 3999) begin
        // Knees change only while the pipeline drains
        en = 1'b1;
        repeat (LATENCY) @(negedge clk);
        filled = 0;
        new_curve(sample % 8000 == 3999);
      end
      en = ($urandom_range(99) < 75);
      case ($urandom_range(
          3
      ))
        0: x = knee_x[$urandom_range(KNEES-1)] + IN_W'($urandom_range(2)) - IN_W'(1);
        1: x = ($urandom_range(1) == 0) ? '0 : '1;
        default: x = IN_W'($urandom);
      endcase
    end
    en = 1'b1;
    repeat (LATENCY + 1) @(negedge clk);
    $display("PWL %0d to %0d bits: %0d outputs checked", IN_W, OUT_W, checked);
    done = 1'b1;
  end

endmodule
