// Segment remainder of one lane, fed in SISO output order and weighted by the lane's position.

module htd_crc_lane
  import htd_pkg::*;
(
    input  logic clk,
    input  crc_t crc_poly,
    input  crc_t lane_weight,    // x^(M*(P-1-p)) mod g
    input  logic step_valid,
    input  logic window_first,
    input  logic segment_first,
    input  logic window_end,
    input  logic hard_even,
    input  logic hard_odd,
    output crc_t segment_next
);

  crc_t window_q;  // bits of the open window
  crc_t power_q;  // weight of the next odd bit
  crc_t segment_q;

  crc_t power;
  crc_t power_x;
  crc_t power_x2;
  crc_t window_base;
  crc_t window_next;
  crc_t segment_base;
  crc_t segment_x2;

  // BIT WEIGHTS
  // A window's first output holds its latest bits, so the weights start at the lane weight and rise by x^2.
  assign power = window_first ? lane_weight : power_q;

  htd_crc_mul_x #(
      .POWER(1)
  ) u_power_x (
      .value   (power),
      .crc_poly(crc_poly),
      .product (power_x)
  );

  htd_crc_mul_x #(
      .POWER(1)
  ) u_power_x2 (
      .value   (power_x),
      .crc_poly(crc_poly),
      .product (power_x2)
  );

  // WINDOW SUM
  assign window_base = window_first ? '0 : window_q;
  assign window_next = window_base ^ ({CRC_WIDTH{hard_even}} & power_x) ^
      ({CRC_WIDTH{hard_odd}} & power);

  // SEGMENT
  // The segment advances by x^2 per output, so it has moved by x^(window bits) when the window folds in.
  assign segment_base = segment_first ? '0 : segment_q;

  htd_crc_mul_x #(
      .POWER(2)
  ) u_segment_x2 (
      .value   (segment_base),
      .crc_poly(crc_poly),
      .product (segment_x2)
  );

  assign segment_next = window_end ? (segment_x2 ^ window_next) : segment_x2;

  always_ff @(posedge clk) begin
    if (step_valid) begin
      window_q  <= window_next;
      power_q   <= power_x2;
      segment_q <= segment_next;
    end
  end

endmodule
