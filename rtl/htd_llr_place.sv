// Placement of input packets by tag, framing checks, side ownership and job hand-over.

module htd_llr_place
  import htd_pkg::*;
#(
    localparam int unsigned PLANE_WIDTH = 2,
    localparam int unsigned NUM_SIDES   = 2,
    localparam int unsigned NUM_TAGS    = 2 ** TAG_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // BEAT AT THE HEAD OF THE INPUT FIFO
    input  logic fifo_place_valid,
    input  logic fifo_place_sop,
    input  tag_t fifo_place_tag,
    input  logic fifo_place_last,
    output logic place_fifo_pop,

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

    // WALKER
    output logic                       place_walk_start,
    output blk_len_t                   place_walk_seg_len,
    output lane_t                      place_walk_last_lane,
    output logic                       place_walk_step,
    input  logic     [PLANE_WIDTH-1:0] walk_place_plane,

    // ROW WRITER
    output side_t place_rows_side,
    output logic  place_rows_tail,
    output logic  place_rows_kill,

    // STATE VIEW
    output qptr_t                       place_expected,
    output load_entry_t                 place_expected_entry,
    output logic        [NUM_SIDES-1:0] place_side_free,
    output logic        [NUM_SIDES-1:0] place_side_loading,
    output logic        [NUM_SIDES-1:0] place_side_loaded,
    output logic        [NUM_SIDES-1:0] place_side_decode
);

  localparam logic [PLANE_WIDTH-1:0] TAIL_PLANE = PLANE_WIDTH'(3);

  typedef enum logic [1:0] {
    PLACE_IDLE = 2'd0,
    PLACE_LOAD = 2'd1,
    PLACE_DROP = 2'd2
  } place_state_e;

  typedef enum logic [1:0] {
    SIDE_FREE    = 2'd0,
    SIDE_LOADING = 2'd1,
    SIDE_LOADED  = 2'd2,
    SIDE_DECODE  = 2'd3
  } side_state_e;

  place_state_e state_q;
  place_state_e state_d;
  qptr_t expected_q;
  logic advanced_q;  // expected_q stepped at the last edge
  side_t load_side_q;
  side_t handover_side_q;
  side_state_e [NUM_SIDES-1:0] side_state_q;
  side_state_e [NUM_SIDES-1:0] side_state_d;
  slot_t [NUM_SIDES-1:0] side_slot_q;
  slot_t [NUM_SIDES-1:0] side_slot_d;
  logic loaded_q;  // side state follows the last row writes by a cycle
  side_t loaded_side_q;
  logic [QUEUE_DEPTH-1:0] stale_q;  // stale packet dropped before the job's step
  logic [QUEUE_DEPTH-1:0] stale_d;

  // EXPECTED JOB
  // The ring registers the entries of the slot read in the last cycle and of
  // the slot after it. The pointer steps by at most one, so after a step the
  // second entry is the expected job's.
  slot_t expected_slot;
  load_entry_t expected_entry;
  logic expected_valid;
  logic expected_done;
  logic expected_abort;
  logic expected_live;

  assign expected_slot  = expected_q[SLOT_WIDTH-1:0];
  assign expected_entry = advanced_q ? ring_loader_next : ring_loader_cur;
  assign expected_valid = (expected_q != ring_loader_tail);
  assign expected_done  = ring_loader_slot_done[expected_slot];
  assign expected_abort = ring_slot_abort[expected_slot];
  assign expected_live  = expected_valid && !expected_done && !expected_abort;

  // OLDEST JOB NOT YET REACHED WITH THE BEAT TAG
  // A packet belongs to the oldest job from the expected one on that has its
  // tag and was not rejected. If firmware aborted that job, the packet is its
  // stale packet.
  qptr_t waiting_count;
  logic [QUEUE_DEPTH-1:0] claim_hit;
  logic [QUEUE_DEPTH-1:0] claim_hit_upper;
  logic [QUEUE_DEPTH-1:0] claim_pick_from;
  logic [QUEUE_DEPTH-1:0] claim_onehot;
  logic claim_valid;
  logic claim_aborted;
  logic later_match;

  assign waiting_count = ring_loader_tail - expected_q;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      slot_t distance;
      distance = slot_t'(i) - expected_slot;
      claim_hit[i] = (qptr_t'(distance) < waiting_count)
          && !ring_loader_slot_done[i]
          && (ring_loader_slot_tag[i] == fifo_place_tag);
      claim_hit_upper[i] = claim_hit[i] && (slot_t'(i) >= expected_slot);
    end
  end

  // Slots at or above the expected slot are older than slots below it.
  assign claim_pick_from = (|claim_hit_upper) ? claim_hit_upper : claim_hit;
  assign claim_onehot = claim_pick_from & (~claim_pick_from + 1'b1);
  assign claim_valid = |claim_hit;
  assign claim_aborted = |(claim_onehot & ring_slot_abort);
  assign later_match = claim_valid && !claim_aborted && !claim_onehot[expected_slot];

  // RESERVED TAG OF THE HEAD BEAT
  // The ring applies the loader's event a cycle after the decision, so the
  // event register is applied here as well to see the reservations one cycle
  // earlier. A reservation wins over a free of the same tag, as in the ring.
  load_event_t event_q;
  logic event_reserve;
  logic head_reserved;

  assign event_reserve = event_q.reserve_valid
      || (event_q.finish_valid && event_q.finish_queued
          && (event_q.finish.status == STATUS_INPUT_ERROR)
          && ring_slot_abort[event_q.finish.slot]);

  always_comb begin
    head_reserved = ring_loader_reserved[fifo_place_tag];
    if (event_q.free_all || (event_q.free_valid && (event_q.free_tag == fifo_place_tag))) begin
      head_reserved = 1'b0;
    end
    if (event_reserve && (event_q.reserve_tag == fifo_place_tag)) begin
      head_reserved = 1'b1;
    end
  end

  // PLACEMENT DECISION
  logic tag_expected;
  logic side_free;
  logic advance;
  logic finish_valid;
  job_status_e finish_status;
  logic finish_queued;
  logic reserve_valid;
  logic free_valid;
  logic free_all;
  logic unknown_packet;
  logic stale_claim;
  logic queued_abort_step;
  logic load_start;
  logic load_step;
  logic load_fail;
  logic load_done;

  assign tag_expected = (fifo_place_tag == expected_entry.tag);
  assign side_free = (side_state_q[load_side_q] == SIDE_FREE);

  always_comb begin
    state_d = state_q;
    place_fifo_pop = 1'b0;
    advance = 1'b0;
    finish_valid = 1'b0;
    finish_status = STATUS_INPUT_ERROR;
    finish_queued = 1'b0;
    reserve_valid = 1'b0;
    free_valid = 1'b0;
    free_all = 1'b0;
    unknown_packet = 1'b0;
    stale_claim = 1'b0;
    queued_abort_step = 1'b0;
    load_start = 1'b0;
    load_step = 1'b0;
    load_fail = 1'b0;
    load_done = 1'b0;

    if (state_q == PLACE_LOAD) begin
      // Abort wins over every framing outcome, including a complete packet.
      if (expected_abort) begin
        advance = 1'b1;
        finish_valid = 1'b1;
        finish_status = STATUS_ABORTED;
        load_fail = 1'b1;
        if (fifo_place_valid && fifo_place_sop) begin
          state_d = PLACE_IDLE;
        end else if (fifo_place_valid) begin
          place_fifo_pop = 1'b1;
          state_d = fifo_place_last ? PLACE_IDLE : PLACE_DROP;
        end else begin
          state_d = PLACE_DROP;
        end
      end else if (fifo_place_valid && fifo_place_sop) begin
        // The new packet stays at the head and is placed from the idle state.
        advance = 1'b1;
        finish_valid = 1'b1;
        load_fail = 1'b1;
        state_d = PLACE_IDLE;
      end else if (fifo_place_valid) begin
        place_fifo_pop = 1'b1;
        if (!tag_expected || (fifo_place_last != (walk_place_plane == TAIL_PLANE))) begin
          advance = 1'b1;
          finish_valid = 1'b1;
          load_fail = 1'b1;
          state_d = fifo_place_last ? PLACE_IDLE : PLACE_DROP;
        end else if (fifo_place_last) begin
          advance   = 1'b1;
          load_done = 1'b1;
          state_d   = PLACE_IDLE;
        end else begin
          load_step = 1'b1;
        end
      end
    end else begin
      // Jobs rejected at push are skipped and jobs aborted while queued finish
      // here, independently of the input beat.
      if (expected_valid && expected_done) begin
        advance = 1'b1;
      end else if (expected_valid && expected_abort) begin
        advance = 1'b1;
        finish_valid = 1'b1;
        finish_status = STATUS_ABORTED;
        finish_queued = 1'b1;
        queued_abort_step = 1'b1;
      end

      if (fifo_place_valid && (state_q == PLACE_DROP)) begin
        if (fifo_place_sop) begin
          state_d = PLACE_IDLE;
        end else begin
          place_fifo_pop = 1'b1;
          if (fifo_place_last) begin
            state_d = PLACE_IDLE;
          end
        end
      end else if (fifo_place_valid && !fifo_place_sop) begin
        place_fifo_pop = 1'b1;
        unknown_packet = 1'b1;
      end else if (fifo_place_valid && (head_reserved || (claim_valid && claim_aborted))) begin
        // Stale packet of an aborted job, dropped with or without an expected
        // job so that it can never wait at the head.
        place_fifo_pop = 1'b1;
        unknown_packet = 1'b1;
        free_valid = head_reserved;
        stale_claim = !head_reserved;
        if (!fifo_place_last) begin
          state_d = PLACE_DROP;
        end
      end else if (fifo_place_valid && expected_live && side_free) begin
        if (tag_expected) begin
          // Every tag reserved so far belongs to an older job.
          place_fifo_pop = 1'b1;
          free_all = 1'b1;
          if (fifo_place_last) begin
            advance = 1'b1;
            finish_valid = 1'b1;
          end else begin
            load_start = 1'b1;
            load_step = 1'b1;
            state_d = PLACE_LOAD;
          end
        end else if (later_match) begin
          advance = 1'b1;
          finish_valid = 1'b1;
          finish_queued = 1'b1;
        end else begin
          place_fifo_pop = 1'b1;
          unknown_packet = 1'b1;
          if (!fifo_place_last) begin
            state_d = PLACE_DROP;
          end
        end
      end
    end

    // A job whose stale packet was dropped reserves nothing at its step.
    reserve_valid = queued_abort_step && !stale_q[expected_slot]
        && !(stale_claim && claim_onehot[expected_slot]);
  end

  // STALE PACKETS OF PENDING ABORTS

  always_comb begin
    stale_d = stale_q;
    if (stale_claim) begin
      stale_d = stale_d | claim_onehot;
    end
    if (advance) begin
      stale_d[expected_slot] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      stale_q <= stale_d;
    end
  end

  // PLACEMENT STATE AND EXPECTED POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PLACE_IDLE;
      expected_q <= '0;
      advanced_q <= 1'b0;
    end else begin
      state_q <= state_d;
      advanced_q <= advance;
      if (advance) begin
        expected_q <= expected_q + 1'b1;
      end
    end
  end

  // SIDES
  logic  handover_fire;
  side_t handover_side_d;

  assign handover_fire   = loader_ctrl_job_valid && ctrl_loader_job_ready;
  assign handover_side_d = handover_fire ? !handover_side_q : handover_side_q;

  always_comb begin
    side_state_d = side_state_q;
    for (int unsigned s = 0; s < NUM_SIDES; s++) begin
      if (ctrl_loader_release_valid && (ctrl_loader_release_side == side_t'(s))) begin
        side_state_d[s] = SIDE_FREE;
      end
      if (handover_fire && (handover_side_q == side_t'(s))) begin
        side_state_d[s] = SIDE_DECODE;
      end
      if (loaded_q && (loaded_side_q == side_t'(s))) begin
        side_state_d[s] = SIDE_LOADED;
      end
      if (load_start && (load_side_q == side_t'(s))) begin
        side_state_d[s] = SIDE_LOADING;
      end
      if (load_fail && (load_side_q == side_t'(s))) begin
        side_state_d[s] = SIDE_FREE;
      end
    end
  end

  always_comb begin
    side_slot_d = side_slot_q;
    if (load_start) begin
      side_slot_d[load_side_q] = expected_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_state_q <= {NUM_SIDES{SIDE_FREE}};
      side_slot_q <= '0;
      load_side_q <= 1'b0;
      handover_side_q <= 1'b0;
      loaded_q <= 1'b0;
      loaded_side_q <= 1'b0;
    end else begin
      side_state_q <= side_state_d;
      loaded_q <= load_done;
      if (load_start) begin
        side_slot_q[load_side_q] <= expected_slot;
      end
      if (load_done) begin
        loaded_side_q <= load_side_q;
        load_side_q   <= !load_side_q;
      end
      if (handover_fire) begin
        handover_side_q <= !handover_side_q;
      end
    end
  end

  // HAND-OVER OUTPUTS
  // Registered from the next state of the sides, so they change in the same
  // cycle as the side flops.
  logic  job_valid_q;
  slot_t job_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_slot_q  <= '0;
    end else begin
      job_valid_q <= (side_state_d[handover_side_d] == SIDE_LOADED);
      job_slot_q  <= side_slot_d[handover_side_d];
    end
  end

  // RING EVENT
  // The ring applies each decision in the cycle after it, from this register.
  load_event_t event_d;

  always_comb begin
    event_d = '0;
    event_d.finish_valid = finish_valid;
    event_d.finish.slot = expected_slot;
    event_d.finish.status = finish_status;
    event_d.finish.stop = STOP_NONE;
    event_d.finish_queued = finish_queued;
    event_d.reserve_valid = reserve_valid;
    event_d.reserve_tag = expected_entry.tag;
    event_d.free_valid = free_valid;
    event_d.free_tag = fifo_place_tag;
    event_d.free_all = free_all;
    event_d.unknown_packet = unknown_packet;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  // OUTPUTS
  assign loader_ring_event = event_q;
  assign loader_ring_read_slot = expected_slot;

  assign loader_ctrl_job_valid = job_valid_q;
  assign loader_ctrl_job_slot = job_slot_q;
  assign loader_ctrl_job_side = handover_side_q;

  assign place_walk_start = load_start;
  assign place_walk_seg_len = expected_entry.seg_len;
  assign place_walk_last_lane = lane_t'((1 << expected_entry.log2p) - 1);
  assign place_walk_step = load_step;

  assign place_rows_side = load_side_q;
  assign place_rows_tail = load_done;
  assign place_rows_kill = load_fail;

  assign place_expected = expected_q;
  assign place_expected_entry = expected_entry;
  always_comb begin
    for (int unsigned s = 0; s < NUM_SIDES; s++) begin
      place_side_free[s] = (side_state_q[s] == SIDE_FREE);
      place_side_loading[s] = (side_state_q[s] == SIDE_LOADING);
      place_side_loaded[s] = (side_state_q[s] == SIDE_LOADED);
      place_side_decode[s] = (side_state_q[s] == SIDE_DECODE);
    end
  end

endmodule
