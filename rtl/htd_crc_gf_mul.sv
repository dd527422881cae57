// Product of two residues modulo the CRC polynomial in one cycle.

module htd_crc_gf_mul
  import htd_pkg::*;
(
    input  crc_t                 multiplicand,
    input  crc_t                 multiplier,
    input  crc_t [CRC_WIDTH-2:0] reduce_table,  // x^(24+j) mod g
    output crc_t                 product
);

  localparam int unsigned FULL_WIDTH = 2 * CRC_WIDTH - 1;

  logic [FULL_WIDTH-1:0] full_product;

  // CARRY-LESS PRODUCT
  always_comb begin
    for (int degree = 0; degree < FULL_WIDTH; degree++) begin
      logic [CRC_WIDTH-1:0] terms;
      terms = '0;
      for (int i = 0; i < CRC_WIDTH; i++) begin
        if ((degree - i >= 0) && (degree - i < CRC_WIDTH)) begin
          terms[i] = multiplicand[i] & multiplier[degree-i];
        end
      end
      full_product[degree] = ^terms;
    end
  end

  // REDUCTION
  always_comb begin
    for (int bit_index = 0; bit_index < CRC_WIDTH; bit_index++) begin
      logic [CRC_WIDTH-2:0] terms;
      for (int j = 0; j < CRC_WIDTH - 1; j++) begin
        terms[j] = full_product[CRC_WIDTH+j] & reduce_table[j][bit_index];
      end
      product[bit_index] = full_product[bit_index] ^ (^terms);
    end
  end

endmodule
