// Plane, lane and row position of every data beat of the packet being loaded.

module htd_llr_walker
  import htd_pkg::*;
#(
    localparam int unsigned ROT_WIDTH   = $clog2(LLRS_PER_BEAT),
    localparam int unsigned PLANE_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,

    // JOB START AND BEAT STEP
    input logic     place_walk_start,
    input blk_len_t place_walk_seg_len,
    input lane_t    place_walk_last_lane,
    input logic     place_walk_step,

    // POSITION OF THE CURRENT BEAT
    output logic  [  PLANE_WIDTH-1:0] walk_place_plane,
    output lane_t                     walk_rows_lane,
    output logic  [    ROT_WIDTH-1:0] walk_rows_rot,
    output logic                      walk_rows_close_open,
    output logic                      walk_rows_close_new,
    output logic  [CH_ADDR_WIDTH-1:0] walk_rows_addr
);

  localparam blk_len_t BEAT_LLRS = blk_len_t'(LLRS_PER_BEAT);
  localparam logic [CH_ADDR_WIDTH-1:0] PLANE_ROWS = CH_ADDR_WIDTH'(CH_ROWS_PER_PLANE);

  // The beat position is kept as the lane holding LLR 0 of the beat, the LLRs
  // left in that lane from LLR 0 on (remain) and the lane start modulo 32
  // (rot). Every row of a lane starts at LLR rot of some beat.
  logic [PLANE_WIDTH-1:0] plane_q;
  lane_t lane_q;
  blk_len_t remain_q;
  logic [ROT_WIDTH-1:0] rot_q;
  logic [CH_ADDR_WIDTH-1:0] row_q;  // row of the lane to complete next
  logic open_q;  // a row of the lane started in the previous beat
  logic [CH_ADDR_WIDTH-1:0] base_q;  // first row of the plane
  blk_len_t seg_len_q;
  lane_t last_lane_q;

  logic [PLANE_WIDTH-1:0] plane_cur;
  lane_t lane_cur;
  blk_len_t remain_cur;
  logic [ROT_WIDTH-1:0] rot_cur;
  logic [CH_ADDR_WIDTH-1:0] row_cur;
  logic open_cur;
  logic [CH_ADDR_WIDTH-1:0] base_cur;
  blk_len_t seg_len_cur;
  lane_t last_lane_cur;

  logic new_row;
  logic new_row_close;
  logic lane_end;
  logic plane_end;

  // CURRENT POSITION
  always_comb begin
    if (place_walk_start) begin
      plane_cur = '0;
      lane_cur = '0;
      remain_cur = place_walk_seg_len;
      rot_cur = '0;
      row_cur = '0;
      open_cur = 1'b0;
      base_cur = '0;
      seg_len_cur = place_walk_seg_len;
      last_lane_cur = place_walk_last_lane;
    end else begin
      plane_cur = plane_q;
      lane_cur = lane_q;
      remain_cur = remain_q;
      rot_cur = rot_q;
      row_cur = row_q;
      open_cur = open_q;
      base_cur = base_q;
      seg_len_cur = seg_len_q;
      last_lane_cur = last_lane_q;
    end
  end

  // ROWS OF THE BEAT
  // A row starts at LLR rot while the lane still holds that LLR. It closes in
  // the same beat when it is aligned or the lane ends in this beat.
  assign new_row = (blk_len_t'(rot_cur) < remain_cur);
  assign new_row_close = new_row && ((rot_cur == '0) || (remain_cur <= BEAT_LLRS));
  assign lane_end = (remain_cur <= BEAT_LLRS);
  assign plane_end = lane_end && (lane_cur == last_lane_cur);

  assign walk_place_plane = plane_cur;
  assign walk_rows_lane = lane_cur;
  assign walk_rows_rot = rot_cur;
  assign walk_rows_close_open = open_cur;
  assign walk_rows_close_new = new_row_close;
  assign walk_rows_addr = base_cur + row_cur;

  // NEXT POSITION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plane_q <= '0;
      lane_q <= '0;
      remain_q <= '0;
      rot_q <= '0;
      row_q <= '0;
      open_q <= 1'b0;
      base_q <= '0;
      seg_len_q <= '0;
      last_lane_q <= '0;
    end else if (place_walk_step) begin
      seg_len_q   <= seg_len_cur;
      last_lane_q <= last_lane_cur;
      if (!lane_end) begin
        plane_q <= plane_cur;
        lane_q <= lane_cur;
        remain_q <= remain_cur - BEAT_LLRS;
        rot_q <= rot_cur;
        row_q <= row_cur + CH_ADDR_WIDTH'(open_cur) + CH_ADDR_WIDTH'(new_row_close);
        open_q <= new_row && !new_row_close;
        base_q <= base_cur;
      end else if (!plane_end) begin
        // The next lane starts at LLR remain of this beat.
        plane_q <= plane_cur;
        lane_q <= lane_cur + 1'b1;
        remain_q <= remain_cur + seg_len_cur - BEAT_LLRS;
        rot_q <= remain_cur[ROT_WIDTH-1:0];
        row_q <= '0;
        open_q <= (remain_cur != BEAT_LLRS);
        base_q <= base_cur;
      end else begin
        plane_q <= plane_cur + 1'b1;
        lane_q <= '0;
        remain_q <= seg_len_cur;
        rot_q <= '0;
        row_q <= '0;
        open_q <= 1'b0;
        base_q <= base_cur + PLANE_ROWS;
      end
    end
  end

endmodule
