// Saturation, lane realignment and row assembly of loaded beats, and the tail registers.

module htd_llr_rows
  import htd_pkg::*;
#(
    localparam int unsigned ROT_WIDTH = $clog2(LLRS_PER_BEAT),
    localparam int unsigned NUM_SIDES = 2
) (
    input logic clk,
    input logic rst_n,

    // BEAT AND ITS POSITION
    input logic  [IN_DATA_WIDTH-1:0] fifo_rows_data,
    input logic                      place_walk_step,
    input side_t                     place_rows_side,
    input logic                      place_rows_tail,
    input logic                      place_rows_kill,
    input lane_t                     walk_rows_lane,
    input logic  [    ROT_WIDTH-1:0] walk_rows_rot,
    input logic                      walk_rows_close_open,
    input logic                      walk_rows_close_new,
    input logic  [CH_ADDR_WIDTH-1:0] walk_rows_addr,

    // ROW WRITES, CURRENT AND DEFERRED
    output logic                          rows_chan_now_valid,
    output side_t                         rows_chan_now_side,
    output lane_t                         rows_chan_now_lane,
    output logic  [    CH_ADDR_WIDTH-1:0] rows_chan_now_addr,
    output logic  [CH_ROW_DATA_WIDTH-1:0] rows_chan_now_data,
    output logic                          rows_chan_late_valid,
    output side_t                         rows_chan_late_side,
    output lane_t                         rows_chan_late_lane,
    output logic  [    CH_ADDR_WIDTH-1:0] rows_chan_late_addr,
    output logic  [CH_ROW_DATA_WIDTH-1:0] rows_chan_late_data,

    // TAIL REGISTERS
    output logic                                 rows_tail_valid,
    output side_t                                rows_tail_side,
    output llr_t  [NUM_SIDES-1:0][TAIL_LLRS-1:0] rows_tail
);

  typedef llr_t [LLRS_PER_BEAT-1:0] beat_llrs_t;

  localparam llr_t LLR_MIN = llr_t'(-(2 ** (LLR_WIDTH - 1)));
  localparam llr_t LLR_FLOOR = llr_t'(-CHAN_MAX);

  function automatic beat_llrs_t saturate(beat_llrs_t value);
    beat_llrs_t result;
    for (int unsigned j = 0; j < LLRS_PER_BEAT; j++) begin
      result[j] = (value[j] == LLR_MIN) ? LLR_FLOOR : value[j];
    end
    return result;
  endfunction

  // Slot s of the result holds LLR (s + amount) mod 32.
  function automatic beat_llrs_t rotate(beat_llrs_t value, logic [ROT_WIDTH-1:0] amount);
    beat_llrs_t stage;
    beat_llrs_t shifted;
    stage = value;
    for (int unsigned b = 0; b < ROT_WIDTH; b++) begin
      for (int unsigned s = 0; s < LLRS_PER_BEAT; s++) begin
        shifted[s] = stage[(s+(1<<b))&(LLRS_PER_BEAT-1)];
      end
      if (amount[b]) begin
        stage = shifted;
      end
    end
    return stage;
  endfunction

  // STAGE 1 REGISTERS
  logic step_s1_q;
  logic close_open_s1_q;
  logic close_new_s1_q;
  side_t side_s1_q;
  lane_t lane_s1_q;
  logic [ROT_WIDTH-1:0] rot_s1_q;
  logic [CH_ADDR_WIDTH-1:0] addr_s1_q;
  logic tail_s1_q;
  beat_llrs_t beat_s1_q;
  beat_llrs_t beat_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s1_q <= 1'b0;
      close_open_s1_q <= 1'b0;
      close_new_s1_q <= 1'b0;
      side_s1_q <= 1'b0;
      lane_s1_q <= '0;
      rot_s1_q <= '0;
      addr_s1_q <= '0;
      tail_s1_q <= 1'b0;
    end else begin
      step_s1_q <= place_walk_step;
      tail_s1_q <= place_rows_tail;
      if (place_walk_step || place_rows_tail) begin
        side_s1_q <= place_rows_side;
      end
      if (place_walk_step) begin
        close_open_s1_q <= walk_rows_close_open;
        close_new_s1_q <= walk_rows_close_new;
        lane_s1_q <= walk_rows_lane;
        rot_s1_q <= walk_rows_rot;
        addr_s1_q <= walk_rows_addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (place_walk_step || place_rows_tail) begin
      beat_s1_q <= saturate(beat_llrs_t'(fifo_rows_data));
    end
    if (step_s1_q) begin
      beat_prev_q <= beat_s1_q;
    end
  end

  // ROW ASSEMBLY
  // A row that started in the previous beat takes its first 32 - rot slots
  // from that beat and the rest from this one.
  beat_llrs_t rot_now;
  beat_llrs_t rot_prev;
  beat_llrs_t row_joined;

  assign rot_now  = rotate(beat_s1_q, rot_s1_q);
  assign rot_prev = rotate(beat_prev_q, rot_s1_q);

  always_comb begin
    for (int unsigned s = 0; s < LLRS_PER_BEAT; s++) begin
      row_joined[s] = ((s + 32'(rot_s1_q)) < LLRS_PER_BEAT) ? rot_prev[s] : rot_now[s];
    end
  end

  assign rows_chan_now_valid = step_s1_q && (close_open_s1_q || close_new_s1_q);
  assign rows_chan_now_side  = side_s1_q;
  assign rows_chan_now_lane  = lane_s1_q;
  assign rows_chan_now_addr  = addr_s1_q;
  assign rows_chan_now_data  = close_open_s1_q ? row_joined : rot_now;

  // DEFERRED ROW
  // A lane can close two rows in one beat (a full row and its short last
  // row). The second one is written in the next cycle, when the stream has
  // moved on to another lane. It is dropped when the job fails meanwhile.
  logic late_valid_q;
  side_t late_side_q;
  lane_t late_lane_q;
  logic [CH_ADDR_WIDTH-1:0] late_addr_q;
  beat_llrs_t late_data_q;
  logic late_load;

  assign late_load = step_s1_q && close_open_s1_q && close_new_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
      late_side_q  <= 1'b0;
      late_lane_q  <= '0;
      late_addr_q  <= '0;
    end else begin
      late_valid_q <= late_load && !place_rows_kill;
      if (late_load) begin
        late_side_q <= side_s1_q;
        late_lane_q <= lane_s1_q;
        late_addr_q <= addr_s1_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (late_load) begin
      late_data_q <= rot_now;
    end
  end

  assign rows_chan_late_valid = late_valid_q;
  assign rows_chan_late_side  = late_side_q;
  assign rows_chan_late_lane  = late_lane_q;
  assign rows_chan_late_addr  = late_addr_q;
  assign rows_chan_late_data  = late_data_q;

  // TAIL REGISTERS
  llr_t [NUM_SIDES-1:0][TAIL_LLRS-1:0] tail_q;

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SIDES; s++) begin
      if (tail_s1_q && (side_s1_q == side_t'(s))) begin
        tail_q[s] <= beat_s1_q[TAIL_LLRS-1:0];
      end
    end
  end

  assign rows_tail_valid = tail_s1_q;
  assign rows_tail_side = side_s1_q;
  assign rows_tail = tail_q;

endmodule
