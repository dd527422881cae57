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
  typedef struct packed {
    logic [PLANE_WIDTH-1:0]   plane;
    lane_t                    lane;
    blk_len_t                 remain;
    logic [ROT_WIDTH-1:0]     rot;
    logic [CH_ADDR_WIDTH-1:0] row;     // row of the lane to complete next
    logic                     open;    // a row of the lane started in the previous beat
    logic [CH_ADDR_WIDTH-1:0] base;    // first row of the plane
  } walk_pos_t;

  walk_pos_t pos_q;
  blk_len_t seg_len_q;
  lane_t last_lane_q;

  walk_pos_t pos_cur;
  blk_len_t seg_len_cur;
  lane_t last_lane_cur;
  walk_pos_t pos_next;

  // ROWS OF THE BEAT
  // A row starts at LLR rot while the lane still holds that LLR. It closes in
  // the same beat when it is aligned or the lane ends in this beat.
  function automatic logic lane_ends(blk_len_t remain);
    return remain <= BEAT_LLRS;
  endfunction

  function automatic logic row_starts(logic [ROT_WIDTH-1:0] rot, blk_len_t remain);
    return blk_len_t'(rot) < remain;
  endfunction

  function automatic logic row_closes(logic [ROT_WIDTH-1:0] rot, blk_len_t remain);
    return row_starts(rot, remain) && ((rot == '0) || lane_ends(remain));
  endfunction

  // NEXT POSITION
  function automatic walk_pos_t step_pos(walk_pos_t pos, blk_len_t seg_len, lane_t last_lane);
    walk_pos_t next;
    next = pos;
    if (!lane_ends(pos.remain)) begin
      next.remain = pos.remain - BEAT_LLRS;
      next.row = pos.row + CH_ADDR_WIDTH'(pos.open) +
          CH_ADDR_WIDTH'(row_closes(pos.rot, pos.remain));
      next.open = row_starts(pos.rot, pos.remain) && !row_closes(pos.rot, pos.remain);
    end else if (pos.lane != last_lane) begin
      // The next lane starts at LLR remain of this beat.
      next.lane = pos.lane + 1'b1;
      next.remain = pos.remain + seg_len - BEAT_LLRS;
      next.rot = pos.remain[ROT_WIDTH-1:0];
      next.row = '0;
      next.open = (pos.remain != BEAT_LLRS);
    end else begin
      next.plane = pos.plane + 1'b1;
      next.lane = '0;
      next.remain = seg_len;
      next.rot = '0;
      next.row = '0;
      next.open = 1'b0;
      next.base = pos.base + PLANE_ROWS;
    end
    return next;
  endfunction

  // CURRENT POSITION
  // The step from a job start and the step from the held position are formed
  // side by side and chosen last, because the start decision arrives late
  // from the placement logic.
  walk_pos_t start_pos;
  walk_pos_t start_next;
  walk_pos_t held_next;

  assign start_pos = '{remain: place_walk_seg_len, default: '0};
  assign start_next = step_pos(start_pos, place_walk_seg_len, place_walk_last_lane);
  assign held_next = step_pos(pos_q, seg_len_q, last_lane_q);

  assign pos_cur = place_walk_start ? start_pos : pos_q;
  assign seg_len_cur = place_walk_start ? place_walk_seg_len : seg_len_q;
  assign last_lane_cur = place_walk_start ? place_walk_last_lane : last_lane_q;
  assign pos_next = place_walk_start ? start_next : held_next;

  assign walk_place_plane = pos_cur.plane;
  assign walk_rows_lane = pos_cur.lane;
  assign walk_rows_rot = pos_cur.rot;
  assign walk_rows_close_open = pos_cur.open;
  assign walk_rows_close_new = row_closes(pos_cur.rot, pos_cur.remain);
  assign walk_rows_addr = pos_cur.base + pos_cur.row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
      seg_len_q <= '0;
      last_lane_q <= '0;
    end else if (place_walk_step) begin
      pos_q <= pos_next;
      seg_len_q <= seg_len_cur;
      last_lane_q <= last_lane_cur;
    end
  end

endmodule
