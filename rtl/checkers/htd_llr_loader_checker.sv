// Assertions for the LLR input stream, job placement, side ownership and the channel read port.

// verilator lint_off UNUSEDSIGNAL
// Ring entries, LLR data and the decode configuration are only partly checked here.

module htd_llr_loader_checker
  import htd_pkg::*;
#(
    localparam int unsigned NUM_SIDES = 2,
    localparam int unsigned PAIR_SEL_WIDTH = $clog2(CH_PAIRS_PER_ROW),
    localparam int unsigned FIFO_DEPTH = 2,
    localparam int unsigned FIFO_COUNT_WIDTH = $clog2(FIFO_DEPTH + 1),
    localparam int unsigned NUM_TAGS = 2 ** TAG_WIDTH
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
    input tag_t        [QUEUE_DEPTH-1:0] ring_loader_slot_tag,
    input logic        [QUEUE_DEPTH-1:0] ring_loader_slot_done,
    input logic        [QUEUE_DEPTH-1:0] ring_slot_abort,
    input qptr_t                         ring_loader_tail,
    input slot_t                         loader_ring_read_slot,
    input load_entry_t                   ring_loader_cur,
    input load_entry_t                   ring_loader_next,
    input load_event_t                   loader_ring_event,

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
    input logic        [   IN_USER_WIDTH-1:0]                fifo_head_user,
    input logic                                              fifo_place_last,
    input logic        [   IN_DATA_WIDTH-1:0]                fifo_rows_data,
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

  // EXPECTED JOB ENTRY
  // The entry in use is the expected slot's, which never changes while the
  // job waits, and its geometry follows the parallelism rule: P is the
  // largest power of two up to the SISO count that leaves an even segment of
  // at least 32 positions.
  logic expected_waiting;
  logic expected_waiting_q;
  qptr_t expected_q;
  load_entry_t expected_entry_q;
  int unsigned entry_parallel;
  int unsigned entry_segment;
  logic entry_rule_kept;

  assign expected_waiting = (place_expected != ring_loader_tail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_waiting_q <= 1'b0;
      expected_q <= '0;
      expected_entry_q <= '0;
    end else begin
      expected_waiting_q <= expected_waiting;
      expected_q <= place_expected;
      expected_entry_q <= place_expected_entry;
    end
  end

  always_comb begin
    entry_parallel = 1 << place_expected_entry.log2p;
    entry_segment = int'(place_expected_entry.seg_len);
    entry_rule_kept = (entry_parallel <= NUM_SISO)
        && ((entry_parallel == 1) || ((entry_segment % 2 == 0) && (entry_segment >= 32)))
        && ((2 * entry_parallel > NUM_SISO) || (entry_segment % 4 != 0) || (entry_segment < 64));
  end

  a_entry_tag_of_expected_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    expected_waiting |-> (place_expected_entry.tag == ring_loader_slot_tag[expected_slot]));

  a_entry_kept_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    (expected_waiting && expected_waiting_q && (place_expected == expected_q)) |->
      (place_expected_entry == expected_entry_q));

  a_entry_parallelism_rule :
  assert property (@(posedge clk) disable iff (!rst_n) expected_waiting |-> entry_rule_kept);

  // DECISION CYCLE
  // Every event to the ring leaves a register, so the events of a cycle
  // belong to the loader's decision of the cycle before.
  logic head_sop;
  tag_t head_tag;
  logic [QUEUE_DEPTH-1:0] job_waiting;
  logic tag_waiting;
  logic head_of_expected_job;

  assign head_sop = fifo_head_user[TAG_WIDTH];
  assign head_tag = fifo_head_user[TAG_WIDTH-1:0];

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      job_waiting[i] = (qptr_t'(slot_t'(slot_t'(i) - expected_slot))
          < qptr_t'(ring_loader_tail - place_expected))
          && !ring_loader_slot_done[i] && !ring_slot_abort[i];
    end
    tag_waiting = 1'b0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      tag_waiting = tag_waiting || (job_waiting[i] && (ring_loader_slot_tag[i] == head_tag));
    end
  end

  assign head_of_expected_job = job_waiting[expected_slot] && expected_waiting
      && (head_tag == ring_loader_slot_tag[expected_slot]);

  slot_t decision_slot_q;
  tag_t  decision_job_tag_q;
  logic  decision_done_q;
  logic  decision_abort_q;
  logic  decision_pop_q;
  logic  decision_sop_q;
  tag_t  decision_head_tag_q;
  logic  decision_tag_waiting_q;
  logic  decision_head_of_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_slot_q <= '0;
      decision_job_tag_q <= '0;
      decision_done_q <= 1'b0;
      decision_abort_q <= 1'b0;
      decision_pop_q <= 1'b0;
      decision_sop_q <= 1'b0;
      decision_head_tag_q <= '0;
      decision_tag_waiting_q <= 1'b0;
      decision_head_of_job_q <= 1'b0;
    end else begin
      decision_slot_q <= expected_slot;
      decision_job_tag_q <= ring_loader_slot_tag[expected_slot];
      decision_done_q <= ring_loader_slot_done[expected_slot];
      decision_abort_q <= ring_slot_abort[expected_slot];
      decision_pop_q <= place_fifo_pop;
      decision_sop_q <= place_fifo_pop && head_sop;
      decision_head_tag_q <= head_tag;
      decision_tag_waiting_q <= tag_waiting;
      decision_head_of_job_q <= head_of_expected_job;
    end
  end

  // RING EVENTS
  load_event_t ring_event;

  assign ring_event = loader_ring_event;

  a_read_slot_expected :
  assert property (@(posedge clk) disable iff (!rst_n) loader_ring_read_slot == expected_slot);

  // A finish moves the loader on to the next slot in the decision cycle.
  a_finish_expected_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_event.finish_valid |->
      expected_waiting_q && !decision_done_q
      && (ring_event.finish.slot == decision_slot_q)
      && (place_expected == qptr_t'(expected_q + 1'b1)));

  a_finish_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_event.finish_valid |->
      ((ring_event.finish.status == STATUS_INPUT_ERROR)
        || (ring_event.finish.status == STATUS_ABORTED))
      && (ring_event.finish.halves == '0)
      && !ring_event.finish.crc_pass
      && (ring_event.finish.stop == STOP_NONE));

  a_abort_finish_on_aborted_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ring_event.finish_valid && (ring_event.finish.status == STATUS_ABORTED)) |->
      decision_abort_q);

  a_unknown_with_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_event.unknown_packet |-> decision_pop_q);

  // The job's tag goes with every finish, for the reservation that the ring
  // may make when an abort meets an input error.
  a_reserve_tag_of_finished_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_event.finish_valid |-> (ring_event.reserve_tag == decision_job_tag_q));

  a_reserve_or_free_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ring_event.reserve_valid && ring_event.free_all));

  a_free_on_dropped_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_event.free_valid |-> ring_event.unknown_packet && !ring_event.free_all);

  a_expected_within_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    qptr_t'(ring_loader_tail - place_expected) <= qptr_t'(QUEUE_DEPTH));

  // TAG RESERVATIONS
  // The ring applies each event a cycle after the decision. The loader sees
  // the reservations with the event of its last decision applied, which is
  // the view that decides a stale packet.
  logic [NUM_TAGS-1:0] reserved_tags_q;
  logic event_reserve;
  logic head_reserved_view;

  assign event_reserve = ring_event.reserve_valid
      || (ring_event.finish_valid && ring_event.finish_queued
          && (ring_event.finish.status == STATUS_INPUT_ERROR)
          && ring_slot_abort[ring_event.finish.slot]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_tags_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (event_reserve && (ring_event.reserve_tag == tag_t'(t))) begin
          reserved_tags_q[t] <= 1'b1;
        end else if (ring_event.free_all
            || (ring_event.free_valid && (ring_event.free_tag == tag_t'(t)))) begin
          reserved_tags_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    head_reserved_view = reserved_tags_q[head_tag];
    if (ring_event.free_all || (ring_event.free_valid && (ring_event.free_tag == head_tag))) begin
      head_reserved_view = 1'b0;
    end
    if (event_reserve && (ring_event.reserve_tag == head_tag)) begin
      head_reserved_view = 1'b1;
    end
  end

  // STALE PACKETS
  // A sop beat belongs to the oldest job from the expected one on that has
  // its tag and was not rejected. When that job is aborted, or the tag is
  // reserved, the packet is stale: it is dropped whether or not a job waits,
  // and a job whose stale packet went before its finish reserves nothing.
  logic claim_found;
  slot_t claim_slot;
  logic claim_aborted;
  logic stale_view;
  logic expected_live;
  logic [QUEUE_DEPTH-1:0] stale_marks_q;

  always_comb begin
    claim_found = 1'b0;
    claim_slot  = '0;
    for (int unsigned d = 0; d < QUEUE_DEPTH; d++) begin
      slot_t slot;
      slot = expected_slot + slot_t'(d);
      if (!claim_found && (qptr_t'(d) < qptr_t'(ring_loader_tail - place_expected))
          && !ring_loader_slot_done[slot] && (ring_loader_slot_tag[slot] == head_tag)) begin
        claim_found = 1'b1;
        claim_slot  = slot;
      end
    end
  end

  assign claim_aborted = claim_found && ring_slot_abort[claim_slot];
  assign stale_view = head_reserved_view || claim_aborted;
  assign expected_live = expected_waiting && job_waiting[expected_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_marks_q <= '0;
    end else begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (ring_event.finish_valid && (ring_event.finish.slot == slot_t'(i))) begin
          stale_marks_q[i] <= 1'b0;
        end
      end
      if (place_fifo_pop && head_sop && !head_reserved_view && claim_aborted) begin
        stale_marks_q[claim_slot] <= 1'b1;
      end
    end
  end

  logic decision_reserved_q;
  logic decision_claim_aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_reserved_q <= 1'b0;
      decision_claim_aborted_q <= 1'b0;
    end else begin
      decision_reserved_q <= head_reserved_view;
      decision_claim_aborted_q <= claim_aborted;
    end
  end

  // A stale sop beat waits at the head at most for the end of a load or drop.
  a_stale_sop_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fifo_place_valid && head_sop && stale_view) |-> ##[0:1] place_fifo_pop);

  // A packet ahead of its own descriptor is held.
  a_sop_held_without_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fifo_place_valid && head_sop && !stale_view && !expected_live) |-> !place_fifo_pop);

  a_stale_sop_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (place_fifo_pop && head_sop && stale_view) |=> ring_event.unknown_packet);

  // A job that placed a beat, the beat of its own decision cycle included, is
  // not queued.
  logic first_beat_placed;
  logic sop_dropped;
  logic job_started;
  logic job_started_q;

  assign first_beat_placed = decision_sop_q && !ring_event.unknown_packet;
  assign sop_dropped = decision_sop_q && ring_event.unknown_packet;
  assign job_started = (place_expected == expected_q) && (job_started_q || first_beat_placed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_started_q <= 1'b0;
    end else begin
      job_started_q <= job_started;
    end
  end

  a_queued_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_event.finish_valid |->
      (ring_event.finish_queued == !(job_started_q || first_beat_placed)));

  a_reserve_on_queued_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_event.reserve_valid == (ring_event.finish_valid
      && (ring_event.finish.status == STATUS_ABORTED) && ring_event.finish_queued
      && !stale_marks_q[ring_event.finish.slot]));

  a_free_on_reserved_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_event.free_valid == (sop_dropped && decision_reserved_q));

  a_free_tag_of_dropped_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
    sop_dropped |-> (ring_event.free_tag == decision_head_tag_q)
      && (decision_reserved_q || decision_claim_aborted_q || !decision_tag_waiting_q));

  a_free_all_on_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ring_event.free_all == first_beat_placed);

  a_first_beat_of_expected_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_beat_placed |-> decision_head_of_job_q);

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
  // A side becomes loaded two cycles after the placement of its packet's
  // tail beat. The SISOs then get LLRs 0 to 11 of that beat, saturated, one
  // cycle after they are shown the side.
  localparam llr_t LLR_MIN = llr_t'(-(2 ** (LLR_WIDTH - 1)));

  typedef llr_t [TAIL_LLRS-1:0] tail_llrs_t;

  logic [1:0] tail_popped_q;
  tail_llrs_t [1:0] tail_beat_q;
  tail_llrs_t popped_tail;
  logic [NUM_SIDES-1:0] side_loaded_q;
  logic [NUM_SIDES-1:0] tail_known_q;
  tail_llrs_t [NUM_SIDES-1:0] side_tail_q;
  logic decode_side_known_q;
  tail_llrs_t decode_side_tail_q;

  always_comb begin
    for (int unsigned i = 0; i < TAIL_LLRS; i++) begin
      popped_tail[i] = fifo_rows_data[i*LLR_WIDTH+:LLR_WIDTH];
      if (popped_tail[i] == LLR_MIN) begin
        popped_tail[i] = llr_t'(-CHAN_MAX);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_popped_q <= '0;
      tail_beat_q <= '0;
      side_loaded_q <= '0;
      tail_known_q <= '0;
      side_tail_q <= '0;
      decode_side_known_q <= 1'b0;
      decode_side_tail_q <= '0;
    end else begin
      tail_popped_q <= {tail_popped_q[0], place_fifo_pop && fifo_place_last};
      tail_beat_q   <= {tail_beat_q[0], popped_tail};
      side_loaded_q <= place_side_loaded;
      for (int unsigned s = 0; s < NUM_SIDES; s++) begin
        if (place_side_loaded[s] && !side_loaded_q[s]) begin
          tail_known_q[s] <= 1'b1;
          side_tail_q[s]  <= tail_beat_q[1];
        end
      end
      decode_side_known_q <= place_side_decode[ctrl_job_cfg.side]
          && tail_known_q[ctrl_job_cfg.side];
      decode_side_tail_q <= side_tail_q[ctrl_job_cfg.side];
    end
  end

  a_loaded_after_tail_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    (place_side_loaded & ~side_loaded_q) != '0 |-> tail_popped_q[1]);

  a_tail_of_decoded_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    decode_side_known_q |-> (loader_siso_tail == decode_side_tail_q));

endmodule

// verilator lint_on UNUSEDSIGNAL
