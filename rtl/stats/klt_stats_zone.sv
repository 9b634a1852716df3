// Statistics zone sums and zone banks

module klt_stats_zone
  import klt_pkg::*;
#(
    parameter int unsigned LANES    = 2,
    parameter int unsigned CHANNELS = 3,
    parameter int unsigned BANKS    = 2
) (
    input  logic                                                                     clk,
    input  logic                                                                     rst,
    input  logic                                                                     flush,
    input  logic                                                                     start,
    input  logic                                                                     zone_on,
    input  logic     [                    7:0]                                       zone_h,
    input  logic     [           HEIGHT_W-1:0]                                       height,
    input  logic     [              PIX_W-1:0]                                       clip_level,
    input  logic                                                                     in_valid,
    input  logic     [              LANES-1:0][             CHANNELS-1:0][PIX_W-1:0] in_rgb,
    input  logic     [              LANES-1:0]                                       in_hit,
    input  logic     [              LANES-1:0][$clog2(STATS_ZONES_X)-1:0]            in_zone,
    input  logic                                                                     in_row_done,
    input  logic     [      $clog2(BANKS)-1:0]                                       fill_bank,
    output logic                                                                     complete,
    input  logic                                                                     read_en,
    input  logic     [      $clog2(BANKS)-1:0]                                       read_bank,
    input  logic     [$clog2(STATS_ZONES)-1:0]                                       read_addr,
    output logic     [                    3:0][          STATS_SUM_W-1:0]            read_data,
    output logic     [                    1:0]                                       read_corrected,
    output logic                                                                     read_broken,
    input  inj_req_t                                                                 inj,
    output logic                                                                     inj_done
);

  localparam int unsigned FIELDS = 4;
  localparam int unsigned CLIP_FIELD = 3;
  localparam int unsigned ZONE_W = $clog2(STATS_ZONES_X);
  localparam int unsigned ROW_W = $clog2(STATS_ZONES_Y + 1);
  localparam int unsigned ADDR_W = $clog2(STATS_ZONES);
  localparam int unsigned PART_W = FIELDS * STATS_SUM_W / 2;
  localparam int unsigned CODE_W = PART_W + RAM_CHECK_W;
  localparam int unsigned WORD_CODE_W = 2 * CODE_W;
  localparam int unsigned VALUE_W = PIX_W + 1;
  localparam int unsigned START_W = HEIGHT_W + 1;
  localparam logic [ZONE_W-1:0] LAST_ZONE = ZONE_W'(STATS_ZONES_X - 1);
  localparam logic [ROW_W-1:0] ROWS = ROW_W'(STATS_ZONES_Y);

  typedef logic [FIELDS-1:0][STATS_SUM_W-1:0] record_t;
  typedef logic [FIELDS-1:0][VALUE_W-1:0] value_t;

  // Flag clipped pixels and sum each pair
  logic                           valid2;
  logic                           row_done2;
  logic   [LANES-1:0]             hit2;
  logic   [LANES-1:0][ZONE_W-1:0] zone2;
  value_t [LANES-1:0]             lane2;
  value_t                         pair2;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    value_t [LANES-1:0] lane;
    for (int lane_index = 0; lane_index < LANES; lane_index++) begin
      logic clipped;
      clipped = 1'b0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        lane[lane_index][channel] = VALUE_W'(in_rgb[lane_index][channel]);
        clipped |= in_rgb[lane_index][channel] >= clip_level;
      end
      lane[lane_index][CLIP_FIELD] = VALUE_W'(clipped);
    end
    for (int field = 0; field < FIELDS; field++) begin
      pair2[field] <= lane[0][field] + lane[1][field];
    end
    lane2     <= lane;
    hit2      <= in_hit & {LANES{in_valid}};
    zone2     <= in_zone;
    row_done2 <= in_valid && in_row_done;
  end

  // Accumulate the current zone row
  // Every zone has its own adder and takes the sum of whichever lanes hit it,
  // so a pair inside one zone and a run of pairs in one zone both count at
  // full rate without reading a selected sum back.
  record_t sum         [STATS_ZONES_X];
  record_t shadow      [STATS_ZONES_X];
  logic    shadow_full;
  logic    shadow_load;

  assign shadow_load = valid2 && row_done2;

  always_ff @(posedge clk) begin
    for (int zone = 0; zone < STATS_ZONES_X; zone++) begin
      logic hit_left;
      logic hit_right;
      value_t add;
      record_t next;
      hit_left  = hit2[0] && zone2[0] == ZONE_W'(zone);
      hit_right = hit2[1] && zone2[1] == ZONE_W'(zone);
      if (hit_left && hit_right) begin
        add = pair2;
      end else if (hit_left) begin
        add = lane2[0];
      end else if (hit_right) begin
        add = lane2[1];
      end else begin
        add = '0;
      end
      for (int field = 0; field < FIELDS; field++) begin
        next[field] = sum[zone][field] + STATS_SUM_W'(add[field]);
      end
      if (rst || flush || start || shadow_load) begin
        sum[zone] <= '0;
      end else if (valid2) begin
        sum[zone] <= next;
      end
      if (shadow_load) begin
        shadow[zone] <= next;
      end
    end
  end

  // Choose the next record write
  // A completed zone row is drained from the shadow first. Rows that no image
  // row reaches are found by stepping the first line of each zone row and are
  // written as zeros in the free cycles, so a frame usually ends with one row
  // left to drain.
  logic [        ROW_W-1:0] data_row;
  logic [       ZONE_W-1:0] drain_zone;
  logic [        ROW_W-1:0] zero_row;
  logic [       ZONE_W-1:0] zero_zone;
  logic [      START_W-1:0] zero_start;
  logic                     zero_reached;
  logic                     zero_pending;
  logic                     write_data;
  logic                     write_zero;
  logic [STATS_ZONES_Y-1:0] row_written;

  assign zero_pending = zero_row < ROWS;
  assign zero_reached = zone_on && zero_start < START_W'(height);
  assign write_data   = shadow_full;
  assign write_zero   = !shadow_full && zero_pending && !zero_reached;

  always_ff @(posedge clk) begin
    if (rst || flush || start) begin
      shadow_full <= 1'b0;
      data_row    <= '0;
      drain_zone  <= '0;
      zero_row    <= (rst || flush) ? ROWS : '0;
      zero_zone   <= '0;
      zero_start  <= '0;
      row_written <= '0;
    end else begin
      if (write_data) begin
        drain_zone <= drain_zone + 1'b1;
        if (drain_zone == LAST_ZONE) begin
          shadow_full           <= 1'b0;
          data_row              <= data_row + 1'b1;
          row_written[data_row] <= 1'b1;
        end
      end
      if (shadow_load) begin
        shadow_full <= 1'b1;
      end
      if (zero_pending && zero_reached) begin
        zero_row   <= zero_row + 1'b1;
        zero_start <= zero_start + START_W'(zone_h);
      end else if (write_zero) begin
        zero_zone <= zero_zone + 1'b1;
        if (zero_zone == LAST_ZONE) begin
          zero_row              <= zero_row + 1'b1;
          row_written[zero_row] <= 1'b1;
        end
      end
    end
  end

  // Encode the record
  record_t              record;
  logic    [CODE_W-1:0] low_code;
  logic    [CODE_W-1:0] high_code;
  logic    [CODE_W-1:0] flip;
  logic                 write;
  logic    [ADDR_W-1:0] write_addr;

  assign write  = write_data || write_zero;
  assign record = write_data ? shadow[drain_zone] : '0;

  always_comb begin
    if (write_data) begin
      write_addr = {data_row, drain_zone};
    end else begin
      write_addr = {zero_row, zero_zone};
    end
  end

  klt_secded_enc #(
      .DATA_W (PART_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_low_enc (
      .data(record[FIELDS/2-1:0]),
      .code(low_code)
  );

  klt_secded_enc #(
      .DATA_W (PART_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_high_enc (
      .data(record[FIELDS-1:FIELDS/2]),
      .code(high_code)
  );

  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_STATS_BANK)
  ) u_inj_mask (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(write),
      .mask (flip),
      .done (inj_done)
  );

  // Register the write
  logic                     write_valid;
  logic [$clog2(BANKS)-1:0] write_bank;
  logic [       ADDR_W-1:0] write_addr_q;
  logic [  WORD_CODE_W-1:0] write_code;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= write;
    end
  end

  always_ff @(posedge clk) begin
    write_bank   <= fill_bank;
    write_addr_q <= write_addr;
    write_code   <= {high_code, low_code ^ flip};
  end

  assign complete = &row_written && !shadow_full && !write_valid;

  // Keep one RAM per bank
  logic [WORD_CODE_W-1:0] bank_rdata[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = write_valid && write_bank == $clog2(BANKS)'(bank);
    assign bank_read  = read_en && read_bank == $clog2(BANKS)'(bank);

    klt_ram_sp #(
        .DEPTH(STATS_ZONES),
        .WIDTH(WORD_CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_write ? write_addr_q : read_addr),
        .wdata(write_code),
        .rdata(bank_rdata[bank])
    );
  end

  // Decode the read word
  logic [$clog2(BANKS)-1:0] read_bank_q;
  logic [  WORD_CODE_W-1:0] read_code;
  logic [              1:0] part_fixed;
  logic [              1:0] part_broken;

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_bank_q <= read_bank;
    end
  end

  assign read_code = bank_rdata[read_bank_q];

  klt_secded_dec #(
      .DATA_W (PART_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_low_dec (
      .code         (read_code[CODE_W-1:0]),
      .data         (read_data[FIELDS/2-1:0]),
      .corrected    (part_fixed[0]),
      .uncorrectable(part_broken[0])
  );

  klt_secded_dec #(
      .DATA_W (PART_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_high_dec (
      .code         (read_code[WORD_CODE_W-1:CODE_W]),
      .data         (read_data[FIELDS-1:FIELDS/2]),
      .corrected    (part_fixed[1]),
      .uncorrectable(part_broken[1])
  );

  assign read_corrected = 2'(part_fixed[0]) + 2'(part_fixed[1]);
  assign read_broken = |part_broken;

endmodule
