// AXI4-Stream LLR input, placement by tag and the ping-pong channel buffer.

module htd_llr_loader
  import htd_pkg::*;
#(
    localparam int unsigned NUM_TAGS = 2 ** TAG_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic reset_loader_in_service,

    // AXI4-STREAM INPUT
    input  logic                     llr_tvalid,
    output logic                     llr_tready,
    input  logic [IN_DATA_WIDTH-1:0] llr_tdata,
    input  logic [IN_USER_WIDTH-1:0] llr_tuser,
    input  logic                     llr_tlast,

    // JOB RING
    input  tag_t        [QUEUE_DEPTH-1:0] ring_loader_slot_tag,
    input  logic        [QUEUE_DEPTH-1:0] ring_loader_slot_done,
    input  logic        [QUEUE_DEPTH-1:0] ring_slot_abort,
    input  logic        [   NUM_TAGS-1:0] ring_loader_reserved,
    input  qptr_t                         ring_loader_tail,
    output slot_t                         loader_ring_read_slot,
    input  load_entry_t                   ring_loader_cur,
    input  load_entry_t                   ring_loader_next,
    output load_event_t                   loader_ring_event,

    // LOADED JOB HAND-OVER
    output logic  loader_ctrl_job_valid,
    output slot_t loader_ctrl_job_slot,
    output side_t loader_ctrl_job_side,
    input  logic  ctrl_loader_job_ready,
    input  logic  ctrl_loader_release_valid,
    input  side_t ctrl_loader_release_side,

    // CHANNEL READ
    input  job_cfg_t                   ctrl_job_cfg,
    input  half_cfg_t                  ctrl_half_cfg,
    input  logic                       ctrl_dp_flush,
    input  agu_issue_t                 agu_issue,
    output chan_pair_t [ NUM_SISO-1:0] loader_siso_chan,
    output llr_t       [TAIL_LLRS-1:0] loader_siso_tail
);

  localparam int unsigned ROT_WIDTH = $clog2(LLRS_PER_BEAT);
  localparam int unsigned PLANE_WIDTH = 2;
  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned PAIR_SEL_WIDTH = $clog2(CH_PAIRS_PER_ROW);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_WIDTH = IN_DATA_WIDTH + IN_USER_WIDTH + 1;
  localparam int unsigned FIFO_COUNT_WIDTH = $clog2(FIFO_DEPTH + 1);

  // verilator lint_off UNUSEDSIGNAL
  // Only the side of the job, two flags of the half and the step of the issue
  // are used here. The state view signals feed the bound checker.
  job_cfg_t job_cfg_unused;
  half_cfg_t half_cfg_unused;
  agu_issue_t agu_issue_unused;
  logic [FIFO_COUNT_WIDTH-1:0] fifo_count;
  qptr_t place_expected;
  load_entry_t place_expected_entry;
  logic [NUM_SIDES-1:0] place_side_free;
  logic [NUM_SIDES-1:0] place_side_loading;
  logic [NUM_SIDES-1:0] place_side_loaded;
  logic [NUM_SIDES-1:0] place_side_decode;
  logic rows_tail_valid;
  side_t rows_tail_side;
  logic chan_read_valid;
  side_t chan_read_side;
  logic chan_out_load;
  logic [PAIR_SEL_WIDTH-1:0] chan_out_pair;
  // verilator lint_on UNUSEDSIGNAL

  assign job_cfg_unused   = ctrl_job_cfg;
  assign half_cfg_unused  = ctrl_half_cfg;
  assign agu_issue_unused = agu_issue;

  // INPUT FIFO
  // Two entries keep llr_tready a function of flops only and still accept
  // one beat per cycle. The in-service flag holds the ready low in reset.
  logic fifo_push_ready;
  logic fifo_place_valid;
  logic place_fifo_pop;
  logic [FIFO_WIDTH-1:0] fifo_head;
  logic [IN_DATA_WIDTH-1:0] fifo_rows_data;
  logic [IN_USER_WIDTH-1:0] fifo_head_user;
  logic fifo_place_last;

  htd_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_WIDTH)
  ) u_input_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(llr_tvalid && reset_loader_in_service),
      .push_ready(fifo_push_ready),
      .push_data ({llr_tlast, llr_tuser, llr_tdata}),
      .pop_valid (fifo_place_valid),
      .pop_ready (place_fifo_pop),
      .pop_data  (fifo_head),
      .count     (fifo_count)
  );

  assign llr_tready = fifo_push_ready && reset_loader_in_service;
  assign {fifo_place_last, fifo_head_user, fifo_rows_data} = fifo_head;

  // PLACEMENT
  logic place_walk_start;
  blk_len_t place_walk_seg_len;
  lane_t place_walk_last_lane;
  logic place_walk_step;
  logic [PLANE_WIDTH-1:0] walk_place_plane;
  side_t place_rows_side;
  logic place_rows_tail;
  logic place_rows_kill;

  htd_llr_place u_place (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fifo_place_valid         (fifo_place_valid),
      .fifo_place_sop           (fifo_head_user[TAG_WIDTH]),
      .fifo_place_tag           (fifo_head_user[TAG_WIDTH-1:0]),
      .fifo_place_last          (fifo_place_last),
      .place_fifo_pop           (place_fifo_pop),
      .ring_loader_slot_tag     (ring_loader_slot_tag),
      .ring_loader_slot_done    (ring_loader_slot_done),
      .ring_slot_abort          (ring_slot_abort),
      .ring_loader_reserved     (ring_loader_reserved),
      .ring_loader_tail         (ring_loader_tail),
      .loader_ring_read_slot    (loader_ring_read_slot),
      .ring_loader_cur          (ring_loader_cur),
      .ring_loader_next         (ring_loader_next),
      .loader_ring_event        (loader_ring_event),
      .loader_ctrl_job_valid    (loader_ctrl_job_valid),
      .loader_ctrl_job_slot     (loader_ctrl_job_slot),
      .loader_ctrl_job_side     (loader_ctrl_job_side),
      .ctrl_loader_job_ready    (ctrl_loader_job_ready),
      .ctrl_loader_release_valid(ctrl_loader_release_valid),
      .ctrl_loader_release_side (ctrl_loader_release_side),
      .place_walk_start         (place_walk_start),
      .place_walk_seg_len       (place_walk_seg_len),
      .place_walk_last_lane     (place_walk_last_lane),
      .place_walk_step          (place_walk_step),
      .walk_place_plane         (walk_place_plane),
      .place_rows_side          (place_rows_side),
      .place_rows_tail          (place_rows_tail),
      .place_rows_kill          (place_rows_kill),
      .place_expected           (place_expected),
      .place_expected_entry     (place_expected_entry),
      .place_side_free          (place_side_free),
      .place_side_loading       (place_side_loading),
      .place_side_loaded        (place_side_loaded),
      .place_side_decode        (place_side_decode)
  );

  // BEAT POSITION
  lane_t walk_rows_lane;
  logic [ROT_WIDTH-1:0] walk_rows_rot;
  logic walk_rows_close_open;
  logic walk_rows_close_new;
  logic [CH_ADDR_WIDTH-1:0] walk_rows_addr;

  htd_llr_walker u_walker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .place_walk_start    (place_walk_start),
      .place_walk_seg_len  (place_walk_seg_len),
      .place_walk_last_lane(place_walk_last_lane),
      .place_walk_step     (place_walk_step),
      .walk_place_plane    (walk_place_plane),
      .walk_rows_lane      (walk_rows_lane),
      .walk_rows_rot       (walk_rows_rot),
      .walk_rows_close_open(walk_rows_close_open),
      .walk_rows_close_new (walk_rows_close_new),
      .walk_rows_addr      (walk_rows_addr)
  );

  // ROW ASSEMBLY
  logic rows_chan_now_valid;
  side_t rows_chan_now_side;
  lane_t rows_chan_now_lane;
  logic [CH_ADDR_WIDTH-1:0] rows_chan_now_addr;
  logic [CH_ROW_DATA_WIDTH-1:0] rows_chan_now_data;
  logic rows_chan_late_valid;
  side_t rows_chan_late_side;
  lane_t rows_chan_late_lane;
  logic [CH_ADDR_WIDTH-1:0] rows_chan_late_addr;
  logic [CH_ROW_DATA_WIDTH-1:0] rows_chan_late_data;
  llr_t [NUM_SIDES-1:0][TAIL_LLRS-1:0] rows_tail;

  htd_llr_rows u_rows (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fifo_rows_data      (fifo_rows_data),
      .place_walk_step     (place_walk_step),
      .place_rows_side     (place_rows_side),
      .place_rows_tail     (place_rows_tail),
      .place_rows_kill     (place_rows_kill),
      .walk_rows_lane      (walk_rows_lane),
      .walk_rows_rot       (walk_rows_rot),
      .walk_rows_close_open(walk_rows_close_open),
      .walk_rows_close_new (walk_rows_close_new),
      .walk_rows_addr      (walk_rows_addr),
      .rows_chan_now_valid (rows_chan_now_valid),
      .rows_chan_now_side  (rows_chan_now_side),
      .rows_chan_now_lane  (rows_chan_now_lane),
      .rows_chan_now_addr  (rows_chan_now_addr),
      .rows_chan_now_data  (rows_chan_now_data),
      .rows_chan_late_valid(rows_chan_late_valid),
      .rows_chan_late_side (rows_chan_late_side),
      .rows_chan_late_lane (rows_chan_late_lane),
      .rows_chan_late_addr (rows_chan_late_addr),
      .rows_chan_late_data (rows_chan_late_data),
      .rows_tail_valid     (rows_tail_valid),
      .rows_tail_side      (rows_tail_side),
      .rows_tail           (rows_tail)
  );

  // CHANNEL BUFFER
  htd_chan_buf u_chan_buf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rows_chan_now_valid  (rows_chan_now_valid),
      .rows_chan_now_side   (rows_chan_now_side),
      .rows_chan_now_lane   (rows_chan_now_lane),
      .rows_chan_now_addr   (rows_chan_now_addr),
      .rows_chan_now_data   (rows_chan_now_data),
      .rows_chan_late_valid (rows_chan_late_valid),
      .rows_chan_late_side  (rows_chan_late_side),
      .rows_chan_late_lane  (rows_chan_late_lane),
      .rows_chan_late_addr  (rows_chan_late_addr),
      .rows_chan_late_data  (rows_chan_late_data),
      .ctrl_chan_side       (ctrl_job_cfg.side),
      .ctrl_chan_first_half (ctrl_half_cfg.first_half),
      .ctrl_chan_interleaved(ctrl_half_cfg.interleaved),
      .ctrl_dp_flush        (ctrl_dp_flush),
      .agu_chan_valid       (agu_issue.valid),
      .agu_chan_step        (agu_issue.step),
      .loader_siso_chan     (loader_siso_chan),
      .chan_read_valid      (chan_read_valid),
      .chan_read_side       (chan_read_side),
      .chan_out_load        (chan_out_load),
      .chan_out_pair        (chan_out_pair)
  );

  // TAIL OUTPUT
  // The side changes in the cycle of the new job's first half start, and the
  // tail unit takes its first step a cycle later, from this register.
  always_ff @(posedge clk) begin
    loader_siso_tail <= rows_tail[ctrl_job_cfg.side];
  end

endmodule
