// Tone grid builder

module klt_tone_build
  import klt_pkg::*;
#(
    localparam int unsigned COL_W = $clog2(TONE_ZONES_X),
    localparam int unsigned ROW_W = $clog2(TONE_ZONES_Y)
) (
    input  logic                                              clk,
    input  logic                                              rst,
    input  logic                                              flush,
    input  logic                                              row_ready,
    input  logic       [           ROW_W-1:0]                 ready_row,
    input  logic                                              ready_last,
    input  logic       [    TONE_ZONES_X-1:0][TONE_SUM_W-1:0] shadow,
    input  logic       [           COL_W-1:0]                 last_zone_col,
    input  logic       [           ROW_W-1:0]                 last_zone_row,
    input  logic       [      TONE_AREAS-1:0][          15:0] recip_mantissa,
    input  logic       [      TONE_AREAS-1:0][           5:0] recip_shift,
    input  logic       [TONE_CURVE_NODES-1:0][TONE_LOG_W-1:0] curve,
    input  logic       [    TONE_LIMIT_W-1:0]                 boost,
    input  logic       [    TONE_LIMIT_W-1:0]                 cut,
    input  logic       [    TONE_ALPHA_W-1:0]                 alpha,
    input  logic                                              prev_valid,
    output logic                                              prev_read,
    output logic       [TONE_NODE_ADDR_W-1:0]                 prev_addr,
    input  logic                                              prev_return,
    input  tone_node_t                                        prev_node,
    output logic                                              write_valid,
    output logic       [TONE_NODE_ADDR_W-1:0]                 write_addr,
    output tone_node_t                                        write_node,
    output logic                                              write_last,
    output logic                                              busy
);

  localparam int unsigned ACC_W = 64;
  localparam int unsigned SEGMENT_W = 5;
  localparam int unsigned REST_W = 14;
  localparam int unsigned FRACTION_W = 14;
  localparam int unsigned CURVE_STEP = 10240;
  localparam int unsigned SEGMENT_SCALE = 205;
  localparam int unsigned FRACTION_SCALE = 3277;
  localparam int unsigned LIMIT = TONE_GAIN_LIMIT;
  localparam int unsigned ALPHA_MAX = 16;
  localparam int unsigned FACTOR_W = FRACTION_W + 1;
  localparam int unsigned PRODUCT_W = FACTOR_W + FRACTION_W;
  localparam int unsigned T_ACC_W = 36;
  localparam int unsigned STEP_W = TONE_LOG_W + 2;
  localparam int unsigned OFFSET_W = TONE_LOG_W + 4;
  localparam int unsigned BLEND_W = TONE_GAIN_W + 7;

  typedef enum logic [3:0] {
    A_IDLE,
    A_LOAD,
    A_LOW,
    A_MID,
    A_HIGH,
    A_SUM,
    A_SHIFT,
    A_SEGMENT,
    A_HAND
  } level_state_e;

  typedef enum logic [2:0] {
    B_IDLE,
    B_LOW,
    B_HIGH,
    B_SUM,
    B_RAW,
    B_BLEND,
    B_WRITE
  } gain_state_e;

  // Limit the settings
  logic [TONE_LIMIT_W-1:0] boost_limit;
  logic [TONE_LIMIT_W-1:0] cut_limit;
  logic [TONE_ALPHA_W-1:0] alpha_limit;

  assign boost_limit = boost > TONE_LIMIT_W'(LIMIT) ? TONE_LIMIT_W'(LIMIT) : boost;
  assign cut_limit   = cut > TONE_LIMIT_W'(LIMIT) ? TONE_LIMIT_W'(LIMIT) : cut;
  assign alpha_limit = alpha > TONE_ALPHA_W'(ALPHA_MAX) ? TONE_ALPHA_W'(ALPHA_MAX) : alpha;

  // Find the mean level of each zone
  level_state_e                  a_state;
  logic         [     ROW_W-1:0] a_row;
  logic         [     COL_W-1:0] a_col;
  logic                          a_last_row;
  logic         [TONE_SUM_W-1:0] a_sum;
  logic         [          15:0] a_mantissa;
  logic         [           5:0] a_shift;
  logic         [          31:0] a_product;
  logic         [          15:0] a_factor;
  logic         [     ACC_W-1:0] a_acc;
  logic         [     ACC_W-1:0] a_rounding;
  logic         [          31:0] a_low_addend;
  logic         [          31:0] a_high_addend;
  logic                          a_carry;
  logic         [     ACC_W-1:0] a_shifted;
  logic                          a_pick_mid;
  logic                          a_pick_high;
  logic         [TONE_LOG_W-1:0] a_level;
  logic         [ SEGMENT_W-1:0] a_segment;
  logic         [           1:0] a_area;

  logic                          hand_full;
  logic                          hand_take;
  logic         [     ROW_W-1:0] hand_row;
  logic         [     COL_W-1:0] hand_col;
  logic                          hand_last;
  logic         [TONE_LOG_W-1:0] hand_level;
  logic         [ SEGMENT_W-1:0] hand_segment;
  logic         [    REST_W-1:0] hand_rest;

  assign a_area = {a_row == last_zone_row, a_col == last_zone_col};
  assign a_rounding = (a_shift == '0) ? '0 : ACC_W'(1) << (a_shift - 6'd1);
  assign a_shifted = a_acc >> a_shift;

  // Take every factor from the low end of a_sum, which moves down 16 bits
  // after each product, so no select sits in front of the multiply.
  assign a_factor = a_sum[15:0];

  // Add each product into a_acc as two 32-bit halves, the carry of the low
  // half entering the high half a cycle later, because a 64-bit carry chain
  // does not fit in the cycle. The last product has no low half, so the sum
  // is still complete after the SUM step.
  always_comb begin
    if (a_pick_mid) begin
      a_low_addend  = a_product;
      a_high_addend = '0;
    end else if (a_pick_high) begin
      a_low_addend  = {a_product[15:0], 16'd0};
      a_high_addend = 32'(a_product[31:16]);
    end else begin
      a_low_addend  = '0;
      a_high_addend = a_product;
    end
  end

  // A new zone row restarts the level step. Only a zone grid below the
  // 4-quad minimum brings one before the build ends.
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      a_state <= A_IDLE;
    end else if (row_ready) begin
      a_state <= A_LOAD;
    end else begin
      case (a_state)
        A_LOAD:    a_state <= A_LOW;
        A_LOW:     a_state <= A_MID;
        A_MID:     a_state <= A_HIGH;
        A_HIGH:    a_state <= A_SUM;
        A_SUM:     a_state <= A_SHIFT;
        A_SHIFT:   a_state <= A_SEGMENT;
        A_SEGMENT: a_state <= A_HAND;
        A_HAND: begin
          if (!hand_full || hand_take) begin
            a_state <= (a_col == last_zone_col) ? A_IDLE : A_LOAD;
          end
        end
        default:   a_state <= A_IDLE;
      endcase
    end
  end

  // Set the alignment selects a cycle ahead
  always_ff @(posedge clk) begin
    if (rst || flush || row_ready) begin
      a_pick_mid  <= 1'b0;
      a_pick_high <= 1'b0;
    end else begin
      a_pick_mid  <= a_state == A_LOW;
      a_pick_high <= a_pick_mid;
    end
  end

  always_ff @(posedge clk) begin
    if (row_ready) begin
      a_row      <= ready_row;
      a_col      <= '0;
      a_last_row <= ready_last;
    end else if (a_state == A_HAND && (!hand_full || hand_take)) begin
      a_col <= a_col + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    case (a_state)
      A_LOAD: begin
        a_sum      <= shadow[a_col];
        a_mantissa <= recip_mantissa[a_area];
        a_shift    <= recip_shift[a_area];
      end
      A_LOW, A_MID: begin
        a_sum     <= a_sum >> 16;
        a_product <= 32'(a_factor) * 32'(a_mantissa);
      end
      A_HIGH: begin
        a_product <= 32'(a_factor) * 32'(a_mantissa);
      end
      A_SHIFT: begin
        a_level <= (a_shifted > ACC_W'(TONE_LOG_MAX)) ? TONE_LOG_W'(TONE_LOG_MAX) :
            a_shifted[TONE_LOG_W-1:0];
      end
      A_SEGMENT: begin
        a_segment <= SEGMENT_W'((16'(a_level >> 11) * 16'(SEGMENT_SCALE)) >> 10);
      end
      default: ;
    endcase
  end

  // Accumulate the partial products
  always_ff @(posedge clk) begin
    if (a_state == A_LOW) begin
      a_acc   <= a_rounding;
      a_carry <= 1'b0;
    end else if (a_state == A_MID || a_state == A_HIGH || a_state == A_SUM) begin
      {a_carry, a_acc[31:0]} <= 33'(a_acc[31:0]) + 33'(a_low_addend);
      a_acc[ACC_W-1:32] <= a_acc[ACC_W-1:32] + a_high_addend + 32'(a_carry);
    end
  end

  // Hand the level to the gain steps
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      hand_full <= 1'b0;
    end else if (a_state == A_HAND && !row_ready && (!hand_full || hand_take)) begin
      hand_full <= 1'b1;
    end else if (hand_take) begin
      hand_full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (a_state == A_HAND && (!hand_full || hand_take)) begin
      hand_row     <= a_row;
      hand_col     <= a_col;
      hand_last    <= a_last_row && a_col == last_zone_col;
      hand_level   <= a_level;
      hand_segment <= a_segment;
      hand_rest    <= REST_W'(a_level - TONE_LOG_W'(CURVE_STEP) * TONE_LOG_W'(a_segment));
    end
  end

  // Apply the target curve, limits and blend
  gain_state_e                   b_state;
  logic        [      ROW_W-1:0] b_row;
  logic        [      COL_W-1:0] b_col;
  logic                          b_last;
  logic        [ TONE_LOG_W-1:0] b_level;
  logic        [ TONE_LOG_W-1:0] b_curve;
  logic signed [   TONE_LOG_W:0] b_diff;
  logic signed [ TONE_LOG_W+1:0] b_base;
  logic        [ FRACTION_W-1:0] b_fraction;
  logic signed [  PRODUCT_W-1:0] b_multiple;
  logic signed [  PRODUCT_W-1:0] b_product;
  logic signed [   FACTOR_W-1:0] b_left;
  logic signed [    T_ACC_W-1:0] b_acc;
  logic signed [  TONE_GAIN_W:0] b_raw;
  logic signed [TONE_GAIN_W-1:0] b_prev;
  logic signed [    BLEND_W-1:0] b_blend;
  logic signed [   OFFSET_W-1:0] b_offset;
  logic signed [     STEP_W-1:0] b_step;
  logic signed [     STEP_W-1:0] b_boost;
  logic signed [     STEP_W-1:0] b_cut;
  logic signed [  TONE_GAIN_W:0] b_gap;
  logic signed [TONE_GAIN_W-1:0] b_gain;
  logic                          b_pick_diff;
  logic                          b_pick_high;

  assign hand_take = hand_full && (b_state == B_IDLE || b_state == B_WRITE);

  // Select the left operand with flops set a cycle ahead, because the state
  // decode in front of the multiply does not fit in the cycle. The curve
  // slope is taken as its low 14 bits, then as the signed bits above them,
  // which b_diff holds shifted down by then. The right operand is always
  // b_fraction, which holds FRACTION_SCALE outside the two slope products.
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      b_pick_diff <= 1'b0;
      b_pick_high <= 1'b0;
    end else begin
      b_pick_diff <= hand_take || (b_pick_diff && !b_pick_high);
      b_pick_high <= b_pick_diff && !b_pick_high;
    end
  end

  always_comb begin
    if (b_pick_diff) begin
      b_left = {b_pick_high && b_diff[FRACTION_W], b_diff[FRACTION_W-1:0]};
    end else begin
      b_left = {1'b0, hand_rest};
    end
  end

  assign b_multiple = b_left * $signed({1'b0, b_fraction});

  assign b_offset = OFFSET_W'(b_base) + OFFSET_W'(b_acc >>> 14);
  assign b_step = STEP_W'(b_offset >>> 2);
  assign b_boost = $signed(STEP_W'(boost_limit));
  assign b_cut = -$signed(STEP_W'(cut_limit));
  assign b_gap = (TONE_GAIN_W + 1)'(b_raw) - (TONE_GAIN_W + 1)'(b_prev);
  assign b_gain = b_prev + TONE_GAIN_W'((b_blend + BLEND_W'(8)) >>> 4);

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      b_state <= B_IDLE;
    end else if (hand_take) begin
      b_state <= B_LOW;
    end else begin
      case (b_state)
        B_LOW:   b_state <= B_HIGH;
        B_HIGH:  b_state <= B_SUM;
        B_SUM:   b_state <= B_RAW;
        B_RAW:   b_state <= B_BLEND;
        B_BLEND: b_state <= B_WRITE;
        default: b_state <= B_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (hand_take) begin
      b_row <= hand_row;
      b_col <= hand_col;
      b_last <= hand_last;
      b_level <= hand_level;
      b_curve <= curve[hand_segment];
      b_diff <= $signed(
          {1'b0, curve[6'(hand_segment)+6'd1]}
      ) - $signed(
          {1'b0, curve[hand_segment]}
      );
    end else if (b_state == B_LOW) begin
      b_diff <= b_diff >>> FRACTION_W;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush || b_pick_high) begin
      b_fraction <= FRACTION_W'(FRACTION_SCALE);
    end else if (hand_take) begin
      b_fraction <= b_multiple[FRACTION_W+10:11];
    end
  end

  always_ff @(posedge clk) begin
    b_product <= b_multiple;
    case (b_state)
      B_LOW: begin
        b_base <= $signed({2'b0, b_curve}) - $signed({2'b0, b_level}) + 2;
      end
      B_HIGH: begin
        b_acc <= T_ACC_W'(b_product) + 8192;
      end
      B_SUM: begin
        b_acc <= b_acc + (T_ACC_W'(b_product) <<< 14);
      end
      B_RAW: begin
        if (b_step < b_cut) begin
          b_raw <= (TONE_GAIN_W + 1)'(b_cut);
        end else if (b_step > b_boost) begin
          b_raw <= (TONE_GAIN_W + 1)'(b_boost);
        end else begin
          b_raw <= (TONE_GAIN_W + 1)'(b_step);
        end
      end
      B_BLEND: begin
        b_blend <= BLEND_W'(b_gap) * BLEND_W'($signed({1'b0, alpha_limit}));
      end
      default: ;
    endcase
  end

  // Take the previous gain, or zero with no valid grid
  assign prev_read = hand_take && prev_valid;
  assign prev_addr = {hand_row, hand_col};

  always_ff @(posedge clk) begin
    if (hand_take) begin
      b_prev <= '0;
    end else if (prev_return) begin
      b_prev <= prev_node.gain;
    end
  end

  // Write the node
  assign write_valid = b_state == B_WRITE;
  assign write_addr = {b_row, b_col};
  assign write_node.level = b_level;
  assign write_node.gain = b_gain;
  assign write_last = b_last;

  assign busy = a_state != A_IDLE || hand_full || b_state != B_IDLE;

  logic unused_node;
  assign unused_node = ^prev_node.level;

endmodule
