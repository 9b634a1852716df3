// Line-buffer checker

module klt_linebuf_chk #(
    parameter int unsigned K = 4
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        clear,
    input logic                        accept,
    input logic                        in_first,
    input logic                        in_gen,
    input logic [K:0][$clog2(K+2)-1:0] word_select,
    input logic [K:0]                  word_selected,
    input logic [K:0]                  word_write,
    input logic [K:0]                  word_flags
);

  localparam int unsigned SLOTS = K + 1;
  localparam int unsigned SEL_W = $clog2(K + 2);
  localparam logic [SEL_W-1:0] BYPASS = SEL_W'(SLOTS);

  int   live_rows;
  int   gen_rows;
  int   slot_row  [SLOTS];
  int   row_slot;
  int   read_slot;
  int   base_live;
  int   base_gen;
  int   word_row;
  logic word_live;
  logic select_ok;

  function automatic int reflect(int row, int height, logic bottom);
    if (row < 0) return -row;
    if (bottom && row >= height) return 2 * (height - 1) - row;
    return row;
  endfunction

  // Follow which frame row each RAM holds
  always_ff @(posedge clk) begin
    if (rst) begin
      live_rows <= 0;
      gen_rows  <= 0;
    end else begin
      if (clear) begin
        live_rows <= 0;
        gen_rows  <= 0;
      end
      if (accept && in_first) begin
        if (in_gen) begin
          gen_rows <= base_gen + 1;
        end else begin
          live_rows <= base_live + 1;
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (slot == row_slot) slot_row[slot] <= base_live;
          end
        end
      end
    end
  end

  // Expected source of every window row
  always_comb begin
    int unsigned write_slot;
    int expected;
    base_live = clear ? 0 : live_rows;
    base_gen  = clear ? 0 : gen_rows;
    word_live = !in_gen;
    if (in_gen) begin
      word_row = in_first ? base_live + base_gen : base_live + base_gen - 1;
    end else begin
      word_row = in_first ? base_live : base_live - 1;
    end
    write_slot = 0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (word_write[slot]) write_slot = slot;
    end
    row_slot  = write_slot;
    select_ok = 1'b1;
    read_slot = 0;
    for (int unsigned index = 0; index <= K; index++) begin
      expected = reflect(word_row - int'(K) + int'(index), base_live, in_gen);
      if (word_select[index] == BYPASS) begin
        if (!word_live || expected != word_row) select_ok = 1'b0;
      end else begin
        read_slot = int'(word_select[index]);
        if (read_slot >= SLOTS || slot_row[read_slot] != expected) select_ok = 1'b0;
      end
    end
  end

  // Read only RAMs that hold a row of this frame. A word taken in a reset
  // cycle is discarded, and disable iff sees only the value after the edge,
  // so every antecedent excludes the reset cycle.
  a_read_flagged :
  assert property (@(posedge clk) disable iff (rst) !rst && accept |-> (word_selected & ~word_flags) == '0)
  else $error("line buffer reads a RAM with no row of this frame");

  // Never write a RAM that the window reads
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (rst) !rst && accept |-> (word_selected & word_write) == '0)
  else $error("line buffer overwrites a row still in the window");

  // Generated rows write nothing
  a_gen_no_write :
  assert property (@(posedge clk) disable iff (rst) !rst && accept && in_gen |-> word_write == '0)
  else $error("line buffer writes during a generated row");

  // Every window row comes from the RAM that holds it
  a_window_rows :
  assert property (@(posedge clk) disable iff (rst)
      !rst && accept && (word_selected != '0 || in_gen) |-> select_ok)
  else $error("line buffer window takes a wrong row");

endmodule
