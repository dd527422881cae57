// Ping-pong channel buffer with one single-port RAM per side and lane, and its read port.

module htd_chan_buf
  import htd_pkg::*;
#(
    localparam int unsigned NUM_SIDES = 2,
    localparam int unsigned PAIR_SEL_WIDTH = $clog2(CH_PAIRS_PER_ROW)
) (
    input logic clk,
    input logic rst_n,

    // ROW WRITES
    input logic                          rows_chan_now_valid,
    input side_t                         rows_chan_now_side,
    input lane_t                         rows_chan_now_lane,
    input logic  [    CH_ADDR_WIDTH-1:0] rows_chan_now_addr,
    input logic  [CH_ROW_DATA_WIDTH-1:0] rows_chan_now_data,
    input logic                          rows_chan_late_valid,
    input side_t                         rows_chan_late_side,
    input lane_t                         rows_chan_late_lane,
    input logic  [    CH_ADDR_WIDTH-1:0] rows_chan_late_addr,
    input logic  [CH_ROW_DATA_WIDTH-1:0] rows_chan_late_data,

    // DECODE READS
    input  side_t                     ctrl_chan_side,
    input  logic                      ctrl_chan_first_half,
    input  logic                      ctrl_chan_interleaved,
    input  logic                      ctrl_dp_flush,
    input  logic                      agu_chan_valid,
    input  step_t                     agu_chan_step,
    output chan_pair_t [NUM_SISO-1:0] loader_siso_chan,

    // READ VIEW
    output logic                       chan_read_valid,
    output side_t                      chan_read_side,
    output logic                       chan_out_load,
    output logic  [PAIR_SEL_WIDTH-1:0] chan_out_pair
);

  typedef llr_t [2*CH_PAIRS_PER_ROW-1:0] row_llrs_t;

  // The read schedule below gives exactly three cycles from issue to output.
  if (READ_LATENCY != 3) begin : g_latency_check
    $error("htd_chan_buf is built for READ_LATENCY = 3");
  end

  localparam logic [CH_ADDR_WIDTH-1:0] PAR1_BASE = CH_ADDR_WIDTH'(CH_ROWS_PER_PLANE);
  localparam logic [CH_ADDR_WIDTH-1:0] PAR2_BASE = CH_ADDR_WIDTH'(2 * CH_ROWS_PER_PLANE);

  // READ SCHEDULE
  // Every lane reads the same row. At the first step of each 16-step block
  // the systematic row is read in the issue cycle and the parity row in the
  // next one. The parity row is forwarded from the RAM output for the block's
  // first step and kept in a buffer for the other 15.
  logic block_start;
  logic sys_read;
  logic valid_s1_q;
  logic block_start_s1_q;
  logic first_half_s1_q;
  side_t side_s1_q;
  logic [PAIR_SEL_WIDTH-1:0] pair_s1_q;
  logic [CH_ADDR_WIDTH-1:0] par_addr_s1_q;
  logic valid_s2_q;
  logic block_start_s2_q;
  side_t side_s2_q;
  logic [PAIR_SEL_WIDTH-1:0] pair_s2_q;
  logic par_read;
  logic [CH_ADDR_WIDTH-1:0] read_addr;
  logic [CH_ADDR_WIDTH-1:0] block_row;

  assign block_start = (agu_chan_step[PAIR_SEL_WIDTH-1:0] == '0);
  assign sys_read = agu_chan_valid && block_start && ctrl_chan_first_half;
  assign par_read = valid_s1_q && block_start_s1_q;
  assign block_row = CH_ADDR_WIDTH'(agu_chan_step[STEP_WIDTH-1:PAIR_SEL_WIDTH]);
  assign read_addr = par_read ? par_addr_s1_q : block_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      block_start_s1_q <= 1'b0;
      first_half_s1_q <= 1'b0;
      side_s1_q <= 1'b0;
      pair_s1_q <= '0;
      par_addr_s1_q <= '0;
      valid_s2_q <= 1'b0;
      block_start_s2_q <= 1'b0;
      side_s2_q <= 1'b0;
      pair_s2_q <= '0;
    end else begin
      valid_s1_q <= agu_chan_valid && !ctrl_dp_flush;
      valid_s2_q <= valid_s1_q && !ctrl_dp_flush;
      if (agu_chan_valid) begin
        block_start_s1_q <= block_start;
        first_half_s1_q <= ctrl_chan_first_half;
        side_s1_q <= ctrl_chan_side;
        pair_s1_q <= agu_chan_step[PAIR_SEL_WIDTH-1:0];
        par_addr_s1_q <= (ctrl_chan_interleaved ? PAR2_BASE : PAR1_BASE) + block_row;
      end
      if (valid_s1_q) begin
        block_start_s2_q <= block_start_s1_q;
        side_s2_q <= side_s1_q;
        pair_s2_q <= pair_s1_q;
      end
    end
  end

  assign chan_read_valid = sys_read || par_read;
  assign chan_read_side  = par_read ? side_s1_q : ctrl_chan_side;

  // RAMS
  row_llrs_t [NUM_SIDES-1:0][NUM_SISO-1:0] ram_rdata;

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side
    for (genvar p = 0; p < NUM_SISO; p++) begin : g_lane
      logic write_now;
      logic write_late;
      logic read;
      logic req;
      logic [CH_ADDR_WIDTH-1:0] addr;
      logic [CH_ROW_DATA_WIDTH-1:0] wdata;

      assign write_now = rows_chan_now_valid
          && (rows_chan_now_side == side_t'(s))
          && (rows_chan_now_lane == lane_t'(p));
      assign write_late = rows_chan_late_valid
          && (rows_chan_late_side == side_t'(s))
          && (rows_chan_late_lane == lane_t'(p));
      assign read = chan_read_valid && (chan_read_side == side_t'(s));
      assign req = write_now || write_late || read;
      assign addr = write_now ? rows_chan_now_addr : (write_late ? rows_chan_late_addr : read_addr);
      assign wdata = write_now ? rows_chan_now_data : rows_chan_late_data;

      htd_ram_1rw #(
          .DEPTH(CH_ROWS),
          .WIDTH(CH_ROW_DATA_WIDTH)
      ) u_ram (
          .clk  (clk),
          .req  (req),
          .write(write_now || write_late),
          .addr (addr),
          .wdata(wdata),
          .rdata(ram_rdata[s][p])
      );
    end
  end

  // ROW BUFFERS AND OUTPUT
  row_llrs_t  [NUM_SISO-1:0] sys_buf_q;
  row_llrs_t  [NUM_SISO-1:0] par_buf_q;
  row_llrs_t  [NUM_SISO-1:0] par_row;
  chan_pair_t [NUM_SISO-1:0] chan_q;

  always_comb begin
    for (int unsigned p = 0; p < NUM_SISO; p++) begin
      par_row[p] = block_start_s2_q ? ram_rdata[side_s2_q][p] : par_buf_q[p];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_SISO; p++) begin
      if (valid_s1_q && block_start_s1_q && first_half_s1_q) begin
        sys_buf_q[p] <= ram_rdata[side_s1_q][p];
      end
      if (valid_s2_q && block_start_s2_q) begin
        par_buf_q[p] <= ram_rdata[side_s2_q][p];
      end
      if (valid_s2_q) begin
        chan_q[p].sys_even <= sys_buf_q[p][{pair_s2_q, 1'b0}];
        chan_q[p].sys_odd  <= sys_buf_q[p][{pair_s2_q, 1'b1}];
        chan_q[p].par_even <= par_row[p][{pair_s2_q, 1'b0}];
        chan_q[p].par_odd  <= par_row[p][{pair_s2_q, 1'b1}];
      end
    end
  end

  assign loader_siso_chan = chan_q;
  assign chan_out_load = valid_s2_q;
  assign chan_out_pair = pair_s2_q;

endmodule
