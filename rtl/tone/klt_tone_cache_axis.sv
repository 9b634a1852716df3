// Tone node selection along one axis

module klt_tone_cache_axis
  import klt_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(TONE_ZONES_X),
    localparam int unsigned COUNT_W = INDEX_W + 1,
    localparam int unsigned POSITION_W = 16
) (
    input  logic                   clk,
    input  logic                   advance,
    input  logic                   first,
    input  logic [    COUNT_W-1:0] zones,
    input  logic [            7:0] size,
    input  logic [ POSITION_W-1:0] last_centre,
    input  logic [           15:0] step_inner,
    input  logic [           15:0] step_last,
    output logic [    INDEX_W-1:0] index0,
    output logic [    INDEX_W-1:0] index1,
    output logic [TONE_FRAC_W-1:0] fraction
);

  localparam int unsigned PRODUCT_W = 32;
  localparam logic [TONE_FRAC_W-1:0] FRACTION_MAX = '1;

  logic [   COUNT_W-1:0] zone_count;
  logic [   COUNT_W-1:0] last_zone;
  logic [   COUNT_W-1:0] count;
  logic [POSITION_W-1:0] position;
  logic [POSITION_W-1:0] next_centre;
  logic [ PRODUCT_W-1:0] product;

  logic [   COUNT_W-1:0] base_count;
  logic [POSITION_W-1:0] base_centre;
  logic [POSITION_W-1:0] new_position;
  logic                  passes;
  logic [   COUNT_W-1:0] new_count;
  logic [POSITION_W-1:0] new_centre;
  logic [ PRODUCT_W-1:0] new_product;
  logic [          15:0] base_step;
  logic [          15:0] cross_step;

  // Register the zone count, which holds through a frame
  always_ff @(posedge clk) begin
    zone_count <= zones;
    last_zone  <= zones - 1'b1;
  end

  // Step from the previous quad, or from before quad 0
  assign base_count   = first ? '0 : count;
  assign new_position = first ? POSITION_W'(1) : position + POSITION_W'(2);

  always_comb begin
    if (!first) begin
      base_centre = next_centre;
    end else if (zone_count == COUNT_W'(1)) begin
      base_centre = last_centre;
    end else begin
      base_centre = POSITION_W'(size);
    end
  end

  // Take the step by the count before quad 0 too, so that first stays off
  // the add. The product is not used until a centre is passed, and passing
  // one sets it anew.
  assign passes = base_count < zone_count && base_centre <= new_position;
  assign base_step = (count == last_zone) ? step_last : step_inner;
  assign cross_step = (base_count + 1'b1 == last_zone) ? step_last : step_inner;

  // Pass at most one centre a quad, because centres are two or more half quads
  // apart
  always_comb begin
    if (passes) begin
      new_count = base_count + 1'b1;
      if (new_count == last_zone) begin
        new_centre = last_centre;
      end else begin
        new_centre = base_centre + POSITION_W'({size, 1'b0});
      end
      new_product = (new_position == base_centre) ? '0 : PRODUCT_W'(cross_step);
    end else begin
      new_count   = base_count;
      new_centre  = base_centre;
      new_product = product + PRODUCT_W'({base_step, 1'b0});
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      count       <= new_count;
      position    <= new_position;
      next_centre <= new_centre;
      product     <= new_product;
      if (new_count == '0) begin
        index0   <= '0;
        index1   <= '0;
        fraction <= '0;
      end else if (new_count == zone_count) begin
        index0   <= INDEX_W'(last_zone);
        index1   <= INDEX_W'(last_zone);
        fraction <= '0;
      end else begin
        index0 <= INDEX_W'(new_count - 1'b1);
        index1 <= INDEX_W'(new_count);
        fraction <= (new_product >> 4) > PRODUCT_W'(FRACTION_MAX) ? FRACTION_MAX :
            new_product[TONE_FRAC_W+3:4];
      end
    end
  end

endmodule
