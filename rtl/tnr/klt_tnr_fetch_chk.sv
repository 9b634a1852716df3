// Reference fetch checker

module klt_tnr_fetch_chk
  import klt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH      = klt_pkg::TNR_FIFO_DEPTH,
    parameter int unsigned MAX_OUTSTANDING = klt_pkg::TNR_MAX_OUTSTANDING,
    parameter int unsigned ROW_BEATS_W     = 9
) (
    input logic                                                           clk,
    input logic                                                           rst,
    input logic [                 AXI_ID_W-1:0]                           arid,
    input logic [               AXI_ADDR_W-1:0]                           araddr,
    input logic [                          7:0]                           arlen,
    input logic [                          2:0]                           arsize,
    input logic [                          1:0]                           arburst,
    input logic [                          3:0]                           arcache,
    input logic [                          2:0]                           arprot,
    input logic                                                           arvalid,
    input logic                                                           arready,
    input logic                                                           rvalid,
    input logic                                                           rready,
    input logic                                                           rlast,
    input logic                                                           beat,
    input logic                                                           beat_last,
    input logic                                                           beat_error,
    input logic                                                           ar_valid,
    input logic                                                           load,
    input logic [                          1:0][          AXI_ADDR_W-5:0] base,
    input logic [                          1:0][                    11:0] stride,
    input logic [              ROW_BEATS_W-1:0]                           row_beats,
    input logic [                          1:0][            HEIGHT_W-1:0] rows,
    input logic [                          1:0][            HEIGHT_W-1:0] rows_ok,
    input logic [                          1:0]                           grant,
    input logic [               AXI_ADDR_W-5:0]                           issue_addr,
    input logic [                          3:0]                           issue_len,
    input logic                                                           issue_plane,
    input logic                                                           push,
    input logic                                                           push_plane,
    input logic [                          1:0][$clog2(FIFO_DEPTH+1)-1:0] fifo_count,
    input logic [                          1:0][$clog2(FIFO_DEPTH+1)-1:0] pending,
    input logic [$clog2(MAX_OUTSTANDING+1)-1:0]                           outstanding,
    input logic                                                           start,
    input logic                                                           flush,
    input logic                                                           stop,
    input logic                                                           drop,
    input logic                                                           forget,
    input logic                                                           quiet,
    input logic                                                           read_error,
    input logic                                                           bus_error,
    input logic                                                           timeout
);

  localparam int unsigned PAGE_BEATS = 256;
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned PTR_W = $clog2(MAX_OUTSTANDING);
  localparam int unsigned WORD_ADDR_W = AXI_ADDR_W - 4;

  logic issue;
  assign issue = |grant;

  // Hold the address channel until it is taken
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ))
  else $error("AR changed before ARREADY");

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (rst)
      arvalid |-> arid == '0 && arsize == 3'd4 && arburst == 2'd1 && arcache == 4'b0011
      && arprot == 3'b000)
  else $error("AR fixed fields wrong");

  a_ar_length :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> arlen < 8'(MAX_BEATS))
  else $error("read burst of %0d beats", arlen + 1);

  a_ar_page :
  assert property (@(posedge clk) disable iff (rst)
      arvalid |-> (32'(araddr[11:4]) + 32'(arlen)) < PAGE_BEATS)
  else $error("read burst at %h of %0d beats crosses 4 KB", araddr, arlen + 1);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> araddr[3:0] == '0)
  else $error("unaligned read address %h", araddr);

  // No new address after a flush, a start, an error response or a fault
  a_stop :
  assert property (@(posedge clk) disable iff (rst) stop |=> !arvalid || $past(arvalid))
  else $error("address presented after the frame's reads ended");

  // No burst from a flush until a start without one, so a frame started in
  // the cycle of a flush never reads
  logic flushed;

  always_ff @(posedge clk) begin
    if (rst) begin
      flushed <= 1'b0;
    end else if (flush) begin
      flushed <= 1'b1;
    end else if (start) begin
      flushed <= 1'b0;
    end
  end

  a_flush_reads :
  assert property (@(posedge clk) disable iff (rst) flushed |-> !issue)
  else $error("burst granted for a frame that a flush ended");

  // Reset and ready levels
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !arvalid && !rready)
  else $error("ARVALID or RREADY high in reset");

  a_rready :
  assert property (@(posedge clk) !rst |-> rready)
  else $error("RREADY low out of reset");

  // Follow each plane row by row from its base
  logic [1:0][WORD_ADDR_W-1:0] row_start;
  logic [1:0][ROW_BEATS_W-1:0] offset;
  logic [1:0][HEIGHT_W-1:0] row;
  logic [ROW_BEATS_W:0] reach;

  assign reach = ROW_BEATS_W'(offset[issue_plane]) + ROW_BEATS_W'(issue_len) + 1'b1;

  always_ff @(posedge clk) begin
    for (int plane = 0; plane < 2; plane++) begin
      if (load) begin
        row_start[plane] <= base[plane];
        offset[plane]    <= '0;
        row[plane]       <= '0;
      end else if (grant[plane]) begin
        if (reach >= (ROW_BEATS_W + 1)'(row_beats)) begin
          row_start[plane] <= row_start[plane] + WORD_ADDR_W'(stride[plane]);
          offset[plane]    <= '0;
          row[plane]       <= row[plane] + 1'b1;
        end else begin
          offset[plane] <= reach[ROW_BEATS_W-1:0];
        end
      end
    end
  end

  a_issue_order :
  assert property (@(posedge clk) disable iff (rst)
      issue |-> issue_addr == row_start[issue_plane] + WORD_ADDR_W'(offset[issue_plane]))
  else $error("plane %0d burst at word %h out of order", issue_plane, issue_addr);

  a_row_end :
  assert property (@(posedge clk) disable iff (rst)
      issue |-> reach <= (ROW_BEATS_W + 1)'(row_beats))
  else $error("plane %0d burst crosses the row end", issue_plane);

  a_answered :
  assert property (@(posedge clk) disable iff (rst)
      issue |-> row[issue_plane] < rows_ok[issue_plane] && row[issue_plane] < rows[issue_plane])
  else $error("plane %0d row %0d read before it was answered", issue_plane, row[issue_plane]);

  a_quiet :
  assert property (@(posedge clk) disable iff (rst) quiet |-> !issue)
  else $error("burst granted in the quiet wait");

  // The quiet wait outlasts an address still on AR
  a_quiet_address :
  assert property (@(posedge clk) disable iff (rst) quiet && ar_valid |=> quiet)
  else $error("quiet wait ended with an address on AR");

  // The R channel reaches the engine through one register
  a_beat_register :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> beat == $past(
      rvalid && rready
  ) && (!beat || beat_last == $past(
      rlast
  )))
  else $error("R beat not taken through the port register");

  // The frame's reads end on an error response or an overdue read
  a_read_error :
  assert property (@(posedge clk) disable iff (rst) (bus_error || timeout) |=> read_error)
  else $error("no read_error after a bus error or time-out");

  a_read_error_cause :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && read_error |-> $past(
      bus_error || timeout
  ))
  else $error("read_error without a bus error or time-out");

  // A frame's first burst waits for the earlier ones
  logic first_due;

  always_ff @(posedge clk) begin
    if (rst || load) begin
      first_due <= 1'b1;
    end else if (issue) begin
      first_due <= 1'b0;
    end
  end

  a_first_alone :
  assert property (@(posedge clk) disable iff (rst) issue && first_due && !load |-> outstanding == '0)
  else $error("first burst granted with %0d earlier bursts outstanding", outstanding);

  // At most 16 bursts outstanding
  a_outstanding :
  assert property (@(posedge clk) disable iff (rst) outstanding <= OUTSTANDING_W'(MAX_OUTSTANDING))
  else $error("%0d bursts outstanding", outstanding);

  a_grant_slot :
  assert property (@(posedge clk) disable iff (rst) issue |-> outstanding < OUTSTANDING_W'(MAX_OUTSTANDING))
  else $error("burst granted with 16 outstanding");

  // Count bursts on the bus until a fault lets the engine forget them
  logic [31:0] in_flight;
  logic faulted;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
      faulted   <= 1'b0;
    end else begin
      in_flight <= in_flight + 32'(arvalid && arready) - 32'(rvalid && rready && rlast && in_flight != '0);
      if (forget) faulted <= 1'b1;
    end
  end

  a_bus_outstanding :
  assert property (@(posedge clk) disable iff (rst || faulted) in_flight <= MAX_OUTSTANDING)
  else $error("%0d read bursts on the bus", in_flight);

  // Reserve room for every beat still to come
  for (genvar plane = 0; plane < 2; plane++) begin : g_plane
    a_reserved :
    assert property (@(posedge clk) disable iff (rst)
        32'(fifo_count[plane]) + 32'(pending[plane]) <= FIFO_DEPTH)
    else $error("plane %0d FIFO over-reserved", plane);

    a_room :
    assert property (@(posedge clk) disable iff (rst)
        grant[plane] |-> 32'(fifo_count[plane]) + 32'(pending[plane]) + 32'(issue_len) + 1 <= FIFO_DEPTH)
    else $error("plane %0d burst granted without room", plane);

    a_not_full :
    assert property (@(posedge clk) disable iff (rst)
        push && push_plane == 1'(plane) |-> 32'(fifo_count[plane]) < FIFO_DEPTH)
    else $error("plane %0d beat pushed into a full FIFO", plane);
  end

  // Route each beat to the plane of its burst, from a queue of our own. A
  // flush, a start or an error response leaves the bursts granted so far
  // without a FIFO.
  logic [MAX_OUTSTANDING-1:0] route_live;
  logic [MAX_OUTSTANDING-1:0] route_plane;
  logic [MAX_OUTSTANDING-1:0][3:0] route_len;
  logic [PTR_W-1:0] route_write;
  logic [PTR_W-1:0] route_read;
  logic [3:0] route_beat;
  logic route_done;

  assign route_done = beat && !quiet && (route_beat == route_len[route_read]);

  always_ff @(posedge clk) begin
    if (rst || forget) begin
      route_live  <= '0;
      route_write <= '0;
      route_read  <= '0;
      route_beat  <= '0;
    end else begin
      if (drop) route_live <= '0;
      if (issue) begin
        route_live[route_write]  <= 1'b1;
        route_plane[route_write] <= issue_plane;
        route_len[route_write]   <= issue_len;
        route_write              <= route_write + 1'b1;
      end
      if (beat && !quiet) begin
        route_beat <= route_done ? '0 : route_beat + 1'b1;
        if (route_done) route_read <= route_read + 1'b1;
      end
    end
  end

  a_route :
  assert property (@(posedge clk) disable iff (rst) push |-> push_plane == route_plane[route_read])
  else $error("beat pushed into the FIFO of plane %0d", push_plane);

  // Every beat of a live burst lands, and no other beat does
  a_beat_lands :
  assert property (@(posedge clk) disable iff (rst)
      beat && !quiet && !forget && route_live[route_read] && !beat_error |-> push)
  else $error("beat of a live burst not pushed");

  a_beat_live :
  assert property (@(posedge clk) disable iff (rst) push |-> route_live[route_read])
  else $error("beat of a dropped burst pushed");

endmodule
