// Per-job CRC constants: reduction table, x^M and the lane weights x^(M*(P-1-p)) mod g.

module htd_crc_setup
  import htd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  crc_t                    start_poly,
    input  blk_len_t                start_seg_len,
    input  log2p_t                  start_log2p,
    output logic                    busy,
    output crc_t                    crc_poly,
    output crc_t     [NUM_SISO-1:0] lane_weight
);

  localparam int unsigned TABLE_SIZE = CRC_WIDTH - 1;
  localparam int unsigned TABLE_PER_CYCLE = 4;
  localparam int unsigned TABLE_CYCLES = (TABLE_SIZE + TABLE_PER_CYCLE - 1) / TABLE_PER_CYCLE;
  localparam int unsigned COUNT_WIDTH = $clog2(K_WIDTH);

  typedef enum logic [1:0] {
    SETUP_IDLE,
    SETUP_TABLE,
    SETUP_POWER,
    SETUP_LANES
  } setup_state_e;

  setup_state_e state_q;
  logic [COUNT_WIDTH-1:0] count_q;
  lane_t lane_q;
  lane_t lane_top;

  crc_t poly_q;
  blk_len_t exponent_q;
  crc_t [TABLE_SIZE-1:0] table_q;
  crc_t [TABLE_PER_CYCLE:0] table_chain;
  crc_t power_q;
  crc_t step_q;  // x^M mod g
  crc_t [NUM_SISO-1:0] weight_q;

  crc_t mul_operand;
  crc_t mul_product;
  crc_t square_times_x;
  crc_t power_next;

  assign busy = (state_q != SETUP_IDLE);
  assign crc_poly = poly_q;
  assign lane_weight = weight_q;

  // P - 1 as a mask of log2p ones
  always_comb begin
    for (int unsigned i = 0; i < LANE_WIDTH; i++) begin
      lane_top[i] = (start_log2p > log2p_t'(i));
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SETUP_IDLE;
      count_q <= '0;
      lane_q  <= '0;
    end else begin
      if (start) begin
        state_q <= SETUP_TABLE;
        count_q <= '0;
        lane_q  <= lane_top;
      end else begin
        case (state_q)
          SETUP_TABLE: begin
            if (count_q == COUNT_WIDTH'(TABLE_CYCLES - 1)) begin
              state_q <= SETUP_POWER;
              count_q <= '0;
            end else begin
              count_q <= count_q + 1'b1;
            end
          end
          SETUP_POWER: begin
            if (count_q == COUNT_WIDTH'(K_WIDTH - 1)) begin
              state_q <= SETUP_LANES;
              count_q <= '0;
            end else begin
              count_q <= count_q + 1'b1;
            end
          end
          SETUP_LANES: begin
            if (lane_q == '0) begin
              state_q <= SETUP_IDLE;
            end else begin
              lane_q <= lane_q - 1'b1;
            end
          end
          default: begin
            state_q <= SETUP_IDLE;
          end
        endcase
      end
    end
  end

  // REDUCTION TABLE
  assign table_chain[0] = power_q;

  for (genvar k = 0; k < TABLE_PER_CYCLE; k++) begin : g_table_chain
    htd_crc_mul_x #(
        .POWER(1)
    ) u_mul_x (
        .value   (table_chain[k]),
        .crc_poly(poly_q),
        .product (table_chain[k+1])
    );
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < TABLE_SIZE; entry++) begin
      if ((state_q == SETUP_TABLE) && (count_q == COUNT_WIDTH'(entry / TABLE_PER_CYCLE))) begin
        table_q[entry] <= table_chain[entry%TABLE_PER_CYCLE];
      end
    end
  end

  // SHARED MULTIPLIER
  assign mul_operand = (state_q == SETUP_LANES) ? step_q : power_q;

  htd_crc_gf_mul u_gf_mul (
      .multiplicand(power_q),
      .multiplier  (mul_operand),
      .reduce_table(table_q),
      .product     (mul_product)
  );

  htd_crc_mul_x #(
      .POWER(1)
  ) u_square_x (
      .value   (mul_product),
      .crc_poly(poly_q),
      .product (square_times_x)
  );

  // Left-to-right square and multiply over the 13 bits of M.
  assign power_next = exponent_q[K_WIDTH-1] ? square_times_x : mul_product;

  // POWERS AND LANE WEIGHTS
  always_ff @(posedge clk) begin
    if (start) begin
      poly_q <= start_poly;
      exponent_q <= start_seg_len;
      power_q <= start_poly;  // x^24 mod g, first table entry
      weight_q <= '0;
    end else begin
      case (state_q)
        SETUP_TABLE: begin
          if (count_q == COUNT_WIDTH'(TABLE_CYCLES - 1)) begin
            power_q <= crc_t'(1);
          end else begin
            power_q <= table_chain[TABLE_PER_CYCLE];
          end
        end
        SETUP_POWER: begin
          exponent_q <= exponent_q << 1;
          if (count_q == COUNT_WIDTH'(K_WIDTH - 1)) begin
            step_q  <= power_next;
            power_q <= crc_t'(1);
          end else begin
            power_q <= power_next;
          end
        end
        SETUP_LANES: begin
          weight_q[lane_q] <= power_q;
          power_q <= mul_product;
        end
        default: begin
        end
      endcase
    end
  end

endmodule
