// Multiplication by a fixed power of x modulo the run-time CRC polynomial.

module htd_crc_mul_x
  import htd_pkg::*;
#(
    parameter int unsigned POWER = 1
) (
    input  crc_t value,
    input  crc_t crc_poly,
    output crc_t product
);

  always_comb begin
    product = value;
    for (int unsigned step = 0; step < POWER; step++) begin
      product = {product[CRC_WIDTH-2:0], 1'b0} ^ (product[CRC_WIDTH-1] ? crc_poly : '0);
    end
  end

endmodule
