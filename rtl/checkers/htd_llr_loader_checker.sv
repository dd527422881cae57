// Assertions for the LLR input stream, job placement, side ownership and the channel read port.

// verilator lint_off UNUSEDSIGNAL
// Ring entries, LLR data and the decode configuration are only partly checked here.

module htd_llr_loader_checker
  import htd_pkg::*;
#(
    localparam int unsigned NUM_SIDES = 2,
    localparam int unsigned PAIR_SEL_WIDTH = $clog2(CH_PAIRS_PER_ROW),
    localparam int unsigned FIFO_DEPTH = 2,
    localparam int unsigned FIFO_COUNT_WIDTH = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic reset_loader_in_service,

    // AXI4-STREAM INPUT
    input logic                     llr_tvalid,
    input logic                     llr_tready,
    input logic [IN_DATA_WIDTH-1:0] llr_tdata,
    input logic [IN_USER_WIDTH-1:0] llr_tuser,
    input logic                     llr_tlast,

    // JOB RING
    input tag_t        [QUEUE_DEPTH-1:0] regs_slot_tag,
    input logic        [QUEUE_DEPTH-1:0] regs_slot_done,
    input logic        [QUEUE_DEPTH-1:0] regs_slot_abort,
    input qptr_t                         regs_q_tail,
    input slot_t                         loader_regs_read_slot,
    input load_entry_t                   regs_loader_cur,
    input load_entry_t                   regs_loader_next,
    input logic                          loader_regs_finish_valid,
    input finish_t                       loader_regs_finish,
    input logic                          loader_regs_reserve_valid,
    input tag_t                          loader_regs_reserve_tag,
    input logic                          loader_regs_free_valid,
    input tag_t                          loader_regs_free_tag,
    input logic                          loader_regs_free_all,
    input logic                          loader_regs_unknown_packet,

    // LOADED JOB HAND-OVER
    input logic  loader_ctrl_job_valid,
    input slot_t loader_ctrl_job_slot,
    input side_t loader_ctrl_job_side,
    input logic  ctrl_loader_job_ready,
    input logic  ctrl_loader_release_valid,
    input side_t ctrl_loader_release_side,

    // CHANNEL READ
    input job_cfg_t                   ctrl_job_cfg,
    input half_cfg_t                  ctrl_half_cfg,
    input logic                       ctrl_dp_flush,
    input agu_issue_t                 agu_issue,
    input chan_pair_t [ NUM_SISO-1:0] loader_siso_chan,
    input llr_t       [TAIL_LLRS-1:0] loader_siso_tail,

    // INTERNAL
    input logic        [FIFO_COUNT_WIDTH-1:0]                fifo_count,
    input logic                                              fifo_place_valid,
    input logic                                              place_fifo_pop,
    input qptr_t                                             place_expected,
    input load_entry_t                                       place_expected_entry,
    input logic        [       NUM_SIDES-1:0]                place_side_free,
    input logic        [       NUM_SIDES-1:0]                place_side_loading,
    input logic        [       NUM_SIDES-1:0]                place_side_loaded,
    input logic        [       NUM_SIDES-1:0]                place_side_decode,
    input logic                                              rows_chan_now_valid,
    input side_t                                             rows_chan_now_side,
    input lane_t                                             rows_chan_now_lane,
    input logic                                              rows_chan_late_valid,
    input side_t                                             rows_chan_late_side,
    input lane_t                                             rows_chan_late_lane,
    input logic                                              rows_tail_valid,
    input side_t                                             rows_tail_side,
    input llr_t        [       NUM_SIDES-1:0][TAIL_LLRS-1:0] rows_tail,
    input logic                                              chan_read_valid,
    input side_t                                             chan_read_side,
    input logic                                              chan_out_load,
    input logic        [  PAIR_SEL_WIDTH-1:0]                chan_out_pair
);

  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset of the unit synchronously.

  logic block_start;
  logic [PAIR_SEL_WIDTH-1:0] issue_pair;
  slot_t expected_slot;

  assign issue_pair = agu_issue.step[PAIR_SEL_WIDTH-1:0];
  assign block_start = agu_issue.valid && (issue_pair == '0);
  assign expected_slot = place_expected[SLOT_WIDTH-1:0];

  // INPUT STREAM
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !llr_tready);

  a_not_in_service_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reset_loader_in_service);

  // The port takes a beat in the first cycle after the release of the reset.
  a_in_service_after_reset :
  assert property (@(posedge clk) rst_n |-> reset_loader_in_service);

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_tready == (fifo_count != FIFO_COUNT_WIDTH'(FIFO_DEPTH)));

  a_input_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (llr_tvalid && !llr_tready) |=>
      llr_tvalid && $stable(
      llr_tdata
  ) && $stable(
      llr_tuser
  ) && $stable(
      llr_tlast
  ));

  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FIFO_COUNT_WIDTH'(FIFO_DEPTH));

  a_pop_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) place_fifo_pop |-> fifo_place_valid);

  // RING EVENTS
  a_finish_expected_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_regs_finish_valid |->
      (place_expected != regs_q_tail)
      && (loader_regs_finish.slot == expected_slot)
      && !regs_slot_done[expected_slot]);

  a_finish_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_regs_finish_valid |->
      ((loader_regs_finish.status == STATUS_INPUT_ERROR)
        || (loader_regs_finish.status == STATUS_ABORTED))
      && (loader_regs_finish.halves == '0)
      && !loader_regs_finish.crc_pass
      && (loader_regs_finish.stop == STOP_NONE));

  a_abort_finish_on_aborted_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loader_regs_finish_valid && (loader_regs_finish.status == STATUS_ABORTED)) |->
      regs_slot_abort[expected_slot]);

  a_unknown_with_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_regs_unknown_packet |-> place_fifo_pop);

  a_reserve_with_abort_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_regs_reserve_valid |->
      loader_regs_finish_valid
      && (loader_regs_finish.status == STATUS_ABORTED)
      && (loader_regs_reserve_tag == regs_slot_tag[expected_slot]));

  a_reserve_or_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(loader_regs_reserve_valid && (loader_regs_free_valid || loader_regs_free_all)));

  a_free_on_dropped_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_regs_free_valid |-> loader_regs_unknown_packet && !loader_regs_free_all);

  a_free_all_on_placed_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_regs_free_all |-> place_fifo_pop && !loader_regs_unknown_packet);

  a_expected_within_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    qptr_t'(regs_q_tail - place_expected) <= qptr_t'(QUEUE_DEPTH));

  // EXPECTED JOB ENTRY
  // The ring registers the entries of the read slot and of the slot after it.
  logic  expected_waiting;
  slot_t read_slot_q;
  slot_t read_next_slot;
  logic  cur_selected;
  logic  next_selected;

  always_ff @(posedge clk) begin
    read_slot_q <= loader_regs_read_slot;
  end

  assign expected_waiting = (place_expected != regs_q_tail);
  assign read_next_slot = read_slot_q + 1'b1;
  assign cur_selected = (read_slot_q == expected_slot) && (place_expected_entry == regs_loader_cur);
  assign next_selected = (read_next_slot == expected_slot)
      && (place_expected_entry == regs_loader_next);

  a_entry_tag_of_expected_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    expected_waiting |-> (place_expected_entry.tag == regs_slot_tag[expected_slot]));

  a_entry_from_read_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    expected_waiting |-> cur_selected || next_selected);

  // HAND-OVER
  logic take;
  logic take_q;
  slot_t job_slot_q;
  side_t next_side_q;
  logic [NUM_SIDES-1:0] side_loading_q;
  slot_t [NUM_SIDES-1:0] side_slot_q;

  assign take = loader_ctrl_job_valid && ctrl_loader_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      job_slot_q <= '0;
      next_side_q <= 1'b0;
    end else begin
      take_q <= take;
      job_slot_q <= loader_ctrl_job_slot;
      if (take) begin
        next_side_q <= !next_side_q;
      end
    end
  end

  // Slot of each side's job, taken when the side starts loading
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_loading_q <= '0;
      side_slot_q <= '0;
    end else begin
      side_loading_q <= place_side_loading;
      for (int unsigned s = 0; s < NUM_SIDES; s++) begin
        if (place_side_loading[s] && !side_loading_q[s]) begin
          side_slot_q[s] <= expected_slot;
        end
      end
    end
  end

  a_job_valid_on_loaded_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_ctrl_job_valid == place_side_loaded[next_side_q]);

  a_job_slot_of_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_ctrl_job_valid |-> (loader_ctrl_job_slot == side_slot_q[next_side_q]));

  // The ring reads the slot's entry for the controller a cycle ahead, so a
  // job's slot must show in the cycle before it is offered. Only a take in
  // that cycle may change it, and the controller never takes twice in a row.
  a_job_slot_shown_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loader_ctrl_job_valid && !take_q) |-> (loader_ctrl_job_slot == job_slot_q));

  a_job_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loader_ctrl_job_valid && !ctrl_loader_job_ready) |=>
      loader_ctrl_job_valid && $stable(
      loader_ctrl_job_slot
  ) && $stable(
      loader_ctrl_job_side
  ));

  a_job_sides_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_ctrl_job_valid |-> (loader_ctrl_job_side == next_side_q));

  a_release_decoded_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_loader_release_valid |-> place_side_decode[ctrl_loader_release_side]);

  a_one_loading_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(&place_side_loading));

  // CHANNEL BUFFER WRITES
  a_row_write_loading_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    rows_chan_now_valid |-> place_side_loading[rows_chan_now_side]);

  a_late_write_loading_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    rows_chan_late_valid |-> place_side_loading[rows_chan_late_side]);

  a_tail_write_loading_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    rows_tail_valid |-> place_side_loading[rows_tail_side]);

  a_one_write_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rows_chan_now_valid && rows_chan_late_valid) |->
      (rows_chan_now_side != rows_chan_late_side) || (rows_chan_now_lane != rows_chan_late_lane));

  a_no_write_on_read_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    chan_read_valid |->
      !(rows_chan_now_valid && (rows_chan_now_side == chan_read_side))
      && !(rows_chan_late_valid && (rows_chan_late_side == chan_read_side)));

  a_no_write_on_decoded_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    agu_issue.valid |->
      !place_side_loading[ctrl_job_cfg.side] && !place_side_free[ctrl_job_cfg.side]);

  // CHANNEL READ PORT
  a_issue_steps_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    (agu_issue.valid && !ctrl_dp_flush) |=>
      !agu_issue.valid || (agu_issue.step == '0) || (agu_issue.step == $past(
      agu_issue.step
  ) + 1'b1));

  a_block_starts_apart :
  assert property (@(posedge clk) disable iff (!rst_n) block_start |=> !block_start);

  a_sys_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (block_start && ctrl_half_cfg.first_half) |->
      chan_read_valid && (chan_read_side == ctrl_job_cfg.side));

  a_par_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (block_start && !ctrl_dp_flush) |=>
      chan_read_valid && (chan_read_side == $past(
      ctrl_job_cfg.side
  )));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (agu_issue.valid && !ctrl_dp_flush) ##1 !ctrl_dp_flush |=>
      chan_out_load && (chan_out_pair == $past(
      issue_pair, 2
  )));

  a_no_read_output_without_issue :
  assert property (@(posedge clk) disable iff (!rst_n) chan_out_load |-> $past(agu_issue.valid, 2));

  // TAIL OUTPUT
  llr_t [TAIL_LLRS-1:0] decoded_tail;

  assign decoded_tail = rows_tail[ctrl_job_cfg.side];

  a_tail_of_decoded_side :
  assert property (@(posedge clk) disable iff (!rst_n) loader_siso_tail == $past(decoded_tail));

endmodule

// verilator lint_on UNUSEDSIGNAL
