// Reference plane burst cutter

module klt_tnr_fetch_cut
  import klt_pkg::*;
#(
    parameter int unsigned ROW_BEATS_W = 9
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    load,
    input  logic [AXI_ADDR_W-4-1:0] base,
    input  logic [            11:0] stride,
    input  logic [ ROW_BEATS_W-1:0] row_beats,
    input  logic [    HEIGHT_W-1:0] rows,
    input  logic                    grant,
    output logic [AXI_ADDR_W-4-1:0] addr,
    output logic [             4:0] len,
    output logic [    HEIGHT_W-1:0] row,
    output logic [ ROW_BEATS_W-1:0] left,
    output logic                    last,
    output logic                    done
);

  localparam int unsigned WORD_ADDR_W = AXI_ADDR_W - 4;
  localparam int unsigned PAGE_W = 9;
  localparam logic [PAGE_W-1:0] PAGE_BEATS = PAGE_W'(256);
  localparam logic [4:0] MAX_BEATS = 5'd16;

  logic [WORD_ADDR_W-1:0] next_row;
  logic [     PAGE_W-1:0] page_left;
  logic [            4:0] limit;
  logic                   row_end;
  logic [   HEIGHT_W-1:0] row_last;

  // Cut at 16 beats, the 4 KB page and the row end
  assign page_left = PAGE_BEATS - PAGE_W'(addr[7:0]);
  assign limit = (page_left < PAGE_W'(MAX_BEATS)) ? page_left[4:0] : MAX_BEATS;
  assign len = (left < ROW_BEATS_W'(limit)) ? left[4:0] : limit;
  assign row_end = (ROW_BEATS_W'(len) == left);
  assign row_last = rows - 1'b1;
  assign last = row_end && (row == row_last);

  // Step through the plane, one row base ahead
  always_ff @(posedge clk) begin
    if (rst) begin
      done <= 1'b1;
      row  <= '0;
      left <= '0;
    end else if (load) begin
      done <= 1'b0;
      row  <= '0;
      left <= row_beats;
    end else if (grant) begin
      if (row_end) begin
        done <= (row == row_last);
        row  <= row + 1'b1;
        left <= row_beats;
      end else begin
        left <= left - ROW_BEATS_W'(len);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      addr <= base;
    end else if (grant) begin
      addr <= row_end ? next_row : addr + WORD_ADDR_W'(len);
    end
  end

  // Add each stride a cycle after the load or the grant that needs it. The
  // base and the grant arrive late. The first grant comes two cycles after
  // the load and grants of one plane are at least two cycles apart, so the
  // next row base is ready before it is used.
  logic advance;

  always_ff @(posedge clk) begin
    if (rst) begin
      advance <= 1'b0;
    end else begin
      advance <= load || (grant && row_end);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      next_row <= base;
    end else if (advance) begin
      next_row <= next_row + WORD_ADDR_W'(stride);
    end
  end

endmodule
