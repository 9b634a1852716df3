// SECDED test for one code width

module tb_secded_case #(
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned CHECK_W = 7
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int unsigned CODE_W = DATA_W + CHECK_W;
  localparam int unsigned PATTERNS = 4;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] flips;
  logic [CODE_W-1:0] code;
  logic [DATA_W-1:0] decoded;
  logic corrected;
  logic uncorrectable;

  klt_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  klt_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .code         (code ^ flips),
      .data         (decoded),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  // Apply one flip pattern for one cycle and check it
  task automatic apply(logic [CODE_W-1:0] mask, int weight);
    flips <= mask;
    @(negedge clk);
    if (weight == 0 && (decoded !== data || corrected || uncorrectable)) errors++;
    if (weight == 1 && (decoded !== data || !corrected || uncorrectable)) errors++;
    if (weight == 2 && (!uncorrectable || corrected)) errors++;
    @(posedge clk);
  endtask

  // Report row weights of the parity-check matrix
  function automatic void report_rows();
    klt_secded_pkg::columns_t columns;
    int load[CHECK_W];
    string text;
    columns = klt_secded_pkg::hsiao_columns(DATA_W, CHECK_W);
    foreach (load[row]) load[row] = 0;
    for (int column = 0; column < DATA_W; column++) begin
      for (int row = 0; row < CHECK_W; row++) load[row] += int'(columns[column][row]);
    end
    text = "";
    foreach (load[row]) text = {text, $sformatf(" %0d", load[row])};
    $display("SECDED %0d/%0d row weights:%s", DATA_W, CHECK_W, text);
  endfunction

  initial begin
    int singles;
    int doubles;
    done = 1'b0;
    errors = 0;
    singles = 0;
    doubles = 0;
    data = '0;
    flips = '0;
    wait (start);
    report_rows();
    @(posedge clk);
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      case (pattern)
        0: data <= '0;
        1: data <= '1;
        default: data <= DATA_W'({$urandom, $urandom, $urandom, $urandom});
      endcase
      apply('0, 0);
      for (int first = 0; first < CODE_W; first++) begin
        apply(CODE_W'(1) << first, 1);
        singles++;
        for (int second = first + 1; second < CODE_W; second++) begin
          apply((CODE_W'(1) << first) | (CODE_W'(1) << second), 2);
          doubles++;
        end
      end
    end
    $display("SECDED %0d/%0d: %0d single and %0d double flips over %0d words, %0d errors", DATA_W,
             CHECK_W, singles, doubles, PATTERNS, errors);
    done = 1'b1;
  end

endmodule
