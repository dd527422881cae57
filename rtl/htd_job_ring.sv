// Job ring with push validation, abort resolution, retire, tag reservations and registered reads.

module htd_job_ring
  import htd_pkg::*;
#(
    localparam int unsigned NUM_TAGS = 2 ** TAG_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // COMMANDS FROM THE REGISTER FILE
    input  logic  apb_ring_push_valid,
    input  desc_t apb_ring_push_desc,
    input  logic  apb_ring_abort_valid,
    input  tag_t  apb_ring_abort_tag,
    output logic  ring_apb_abort_match,
    output logic  ring_apb_full,
    output qptr_t ring_apb_used,

    // RETIRE INTO THE COMPLETION FIFO
    output logic        ring_comp_valid,
    input  logic        comp_ring_ready,
    output completion_t ring_comp_data,

    // SLOT STATE
    output tag_t  [QUEUE_DEPTH-1:0] ring_loader_slot_tag,
    output logic  [QUEUE_DEPTH-1:0] ring_loader_slot_done,
    output logic  [QUEUE_DEPTH-1:0] ring_slot_abort,
    output logic  [   NUM_TAGS-1:0] ring_loader_reserved,
    output qptr_t                   ring_loader_tail,

    // READ PORTS
    input  slot_t       loader_ring_read_slot,
    output load_entry_t ring_loader_cur,
    output load_entry_t ring_loader_next,
    input  slot_t       loader_ring_job_slot,
    output slot_entry_t ring_ctrl_next,

    // FINISH EVENTS
    // verilator lint_off UNUSEDSIGNAL
    // The register file applies the unknown-packet flag of the loader's event.
    input load_event_t loader_ring_event,
    // verilator lint_on UNUSEDSIGNAL
    input logic        ctrl_ring_finish_valid,
    input finish_t     ctrl_ring_finish,
    input logic        output_ring_finish_valid,
    input finish_t     output_ring_finish,
    input logic        ctrl_ring_decide_valid,
    input slot_t       ctrl_ring_decide_slot
);

  typedef struct packed {
    job_status_e  status;
    half_count_t  halves;
    logic         crc_pass;
    stop_reason_e stop;
  } result_t;

  // Legal LTE block sizes, a multiple of the step of their range
  function automatic logic k_legal(blk_len_t k);
    logic legal;
    legal = 1'b0;
    for (int unsigned r = 0; r < K_RANGES; r++) begin
      if ((k >= blk_len_t'(k_range_first(
              r
          ))) && (k <= blk_len_t'(k_range_last(
              r
          ))) && ((k & blk_len_t'((1 << k_range_step_log2(
              r
          )) - 1)) == '0)) begin
        legal = 1'b1;
      end
    end
    return legal;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The slot number only steers the write.
  function automatic result_t finish_result(finish_t finish);
    result_t result;
    result.status = finish.status;
    result.halves = finish.halves;
    result.crc_pass = finish.crc_pass;
    result.stop = finish.stop;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // The loader has no use for the last step.
  function automatic load_entry_t load_entry(tag_t tag, geom_t geom);
    load_entry_t entry;
    entry.tag = tag;
    entry.log2p = geom.log2p;
    entry.seg_len = geom.seg_len;
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // STATE
  qptr_t head_q;
  qptr_t tail_q;
  desc_t [QUEUE_DEPTH-1:0] slot_desc_q;
  geom_t [QUEUE_DEPTH-1:0] slot_geom_q;
  result_t [QUEUE_DEPTH-1:0] slot_result_q;
  logic [QUEUE_DEPTH-1:0] slot_done_q;
  logic [QUEUE_DEPTH-1:0] slot_abort_q;
  logic [QUEUE_DEPTH-1:0] slot_decided_q;
  logic [NUM_TAGS-1:0] reserved_q;

  // RING LEVEL
  qptr_t ring_used;
  slot_t head_slot;
  slot_t tail_slot;
  logic ring_full;
  logic ring_empty;
  logic [QUEUE_DEPTH-1:0] slot_live;

  assign ring_used  = tail_q - head_q;
  assign head_slot  = head_q[SLOT_WIDTH-1:0];
  assign tail_slot  = tail_q[SLOT_WIDTH-1:0];
  assign ring_full  = (ring_used == qptr_t'(QUEUE_DEPTH));
  assign ring_empty = (ring_used == '0);

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      slot_live[i] = ({1'b0, slot_t'(slot_t'(i) - head_slot)} < ring_used);
    end
  end

  // PUSH VALIDATION AND GEOMETRY
  logic push_fire;
  logic push_reject;
  logic push_reserved;
  geom_t push_geom;
  result_t push_result;
  blk_len_t push_k;
  blk_len_t push_f1;
  blk_len_t push_f2;

  assign push_fire = apb_ring_push_valid;
  assign push_k = apb_ring_push_desc.k;
  assign push_f1 = apb_ring_push_desc.f1;
  assign push_f2 = apb_ring_push_desc.f2;
  assign push_reject = !k_legal(
      push_k
  ) || !push_f1[0] || push_f2[0] || (push_f1 >= push_k) || (push_f2 >= push_k) || push_reserved;
  assign push_geom = job_geometry(push_k);

  always_comb begin
    push_result = '0;
    push_result.status = STATUS_REJECTED;
    push_result.stop = STOP_NONE;
  end

  // LOADER EVENT
  // The loader decides an input error a cycle before it arrives here, so an
  // abort written in the decision cycle has already marked the slot. The job
  // then completes ABORTED, and a job that had placed no beat reserves its tag
  // as a queued job aborted a cycle earlier would.
  logic loader_finish_valid;
  finish_t loader_finish;
  logic loader_abort_meets_error;
  logic reserve_valid;
  tag_t reserve_tag;

  assign loader_finish_valid = loader_ring_event.finish_valid;
  assign loader_abort_meets_error = loader_finish_valid
      && (loader_ring_event.finish.status == STATUS_INPUT_ERROR)
      && slot_abort_q[loader_ring_event.finish.slot];
  assign reserve_valid = loader_ring_event.reserve_valid
      || (loader_abort_meets_error && loader_ring_event.finish_queued);
  assign reserve_tag = loader_ring_event.reserve_tag;

  // A push sees a reservation from the cycle in which it is made, as the
  // loader does, so that no job takes the tag of a stale packet on its way.
  assign push_reserved = reserved_q[apb_ring_push_desc.tag]
      || (reserve_valid && (reserve_tag == apb_ring_push_desc.tag));

  always_comb begin
    loader_finish = loader_ring_event.finish;
    if (loader_abort_meets_error) begin
      loader_finish.status = STATUS_ABORTED;
    end
  end

  // ABORT RESOLUTION
  logic [QUEUE_DEPTH-1:0] abort_candidate;
  logic [QUEUE_DEPTH-1:0] abort_candidate_upper;
  logic [QUEUE_DEPTH-1:0] abort_pick_from;
  logic [QUEUE_DEPTH-1:0] abort_onehot;
  logic [QUEUE_DEPTH-1:0] decide_onehot;
  logic [QUEUE_DEPTH-1:0] slot_finishing;

  // A decision or a finish in the abort cycle fixes the job's status first, so
  // the abort passes over that job and looks for another.
  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      decide_onehot[i] = ctrl_ring_decide_valid && (ctrl_ring_decide_slot == slot_t'(i));
      slot_finishing[i] = (loader_finish_valid && (loader_finish.slot == slot_t'(i)))
          || (ctrl_ring_finish_valid && (ctrl_ring_finish.slot == slot_t'(i)))
          || (output_ring_finish_valid && (output_ring_finish.slot == slot_t'(i)));
      abort_candidate[i] = slot_live[i]
          && !slot_done_q[i]
          && !slot_finishing[i]
          && !slot_abort_q[i]
          && !slot_decided_q[i]
          && !decide_onehot[i]
          && (slot_desc_q[i].tag == apb_ring_abort_tag);
      abort_candidate_upper[i] = abort_candidate[i] && (slot_t'(i) >= head_slot);
    end
  end

  // Slots at or above the head are older than slots below it.
  assign abort_pick_from = (|abort_candidate_upper) ? abort_candidate_upper : abort_candidate;
  assign abort_onehot = abort_pick_from & (~abort_pick_from + 1'b1);
  assign ring_apb_abort_match = |abort_candidate;

  // RETIRE
  logic retire_fire;
  logic [QUEUE_DEPTH-1:0] retire_onehot;

  assign ring_comp_valid = !ring_empty && slot_done_q[head_slot];
  assign retire_fire = ring_comp_valid && comp_ring_ready;

  always_comb begin
    ring_comp_data.tag = slot_desc_q[head_slot].tag;
    ring_comp_data.status = slot_result_q[head_slot].status;
    ring_comp_data.halves = slot_result_q[head_slot].halves;
    ring_comp_data.crc_pass = slot_result_q[head_slot].crc_pass;
    ring_comp_data.stop = slot_result_q[head_slot].stop;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      retire_onehot[i] = retire_fire && (head_slot == slot_t'(i));
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (retire_fire) begin
        head_q <= head_q + 1'b1;
      end
      if (push_fire) begin
        tail_q <= tail_q + 1'b1;
      end
    end
  end

  // SLOT ENTRIES AND RESULTS
  logic [QUEUE_DEPTH-1:0] slot_push;
  logic [QUEUE_DEPTH-1:0] slot_result_write;
  result_t [QUEUE_DEPTH-1:0] slot_result_d;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      slot_push[i] = push_fire && (tail_slot == slot_t'(i));
      slot_result_write[i] = 1'b1;
      if (slot_push[i]) begin
        slot_result_d[i] = push_result;
        slot_result_write[i] = push_reject;
      end else if (loader_finish_valid && (loader_finish.slot == slot_t'(i))) begin
        slot_result_d[i] = finish_result(loader_finish);
      end else if (ctrl_ring_finish_valid && (ctrl_ring_finish.slot == slot_t'(i))) begin
        slot_result_d[i] = finish_result(ctrl_ring_finish);
      end else if (output_ring_finish_valid && (output_ring_finish.slot == slot_t'(i))) begin
        slot_result_d[i] = finish_result(output_ring_finish);
      end else begin
        slot_result_d[i] = slot_result_q[i];
        slot_result_write[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (slot_push[i]) begin
        slot_desc_q[i] <= apb_ring_push_desc;
        slot_geom_q[i] <= push_geom;
      end
      if (slot_result_write[i]) begin
        slot_result_q[i] <= slot_result_d[i];
      end
    end
  end

  // SLOT FLAGS
  logic [QUEUE_DEPTH-1:0] slot_done_d;
  logic [QUEUE_DEPTH-1:0] slot_abort_d;
  logic [QUEUE_DEPTH-1:0] slot_decided_d;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (retire_onehot[i]) begin
        slot_done_d[i] = 1'b0;
      end else if (slot_push[i]) begin
        slot_done_d[i] = push_reject;
      end else begin
        slot_done_d[i] = slot_done_q[i] || slot_result_write[i];
      end
    end
    slot_abort_d   = (slot_abort_q | (apb_ring_abort_valid ? abort_onehot : '0)) & ~retire_onehot;
    slot_decided_d = (slot_decided_q | decide_onehot) & ~retire_onehot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done_q <= '0;
      slot_abort_q <= '0;
      slot_decided_q <= '0;
    end else begin
      slot_done_q <= slot_done_d;
      slot_abort_q <= slot_abort_d;
      slot_decided_q <= slot_decided_d;
    end
  end

  // RESERVED TAGS
  // Each tag is freed on its own. A reservation wins over a free of the same
  // tag in one cycle because it is the newer event.
  logic [NUM_TAGS-1:0] reserve_set;
  logic [NUM_TAGS-1:0] reserve_free;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      reserve_set[t] = reserve_valid && (reserve_tag == tag_t'(t));
      reserve_free[t] = loader_ring_event.free_all
          || (loader_ring_event.free_valid && (loader_ring_event.free_tag == tag_t'(t)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (reserve_set[t]) begin
          reserved_q[t] <= 1'b1;
        end else if (reserve_free[t]) begin
          reserved_q[t] <= 1'b0;
        end
      end
    end
  end

  // READ PORTS
  // A loader port takes the push data when the push writes the slot it reads,
  // which makes the register equal to a plain read one cycle later. The
  // controller port has no bypass because a push never writes a live slot.
  // The data registers are not reset, since no job exists before the first push.
  slot_t read_next_slot;
  load_entry_t push_load_entry;
  load_entry_t loader_cur_d;
  load_entry_t loader_next_d;
  load_entry_t loader_cur_q;
  load_entry_t loader_next_q;
  slot_entry_t ctrl_next_q;

  assign read_next_slot  = loader_ring_read_slot + 1'b1;
  assign push_load_entry = load_entry(apb_ring_push_desc.tag, push_geom);

  always_comb begin
    loader_cur_d =
        load_entry(slot_desc_q[loader_ring_read_slot].tag, slot_geom_q[loader_ring_read_slot]);
    if (slot_push[loader_ring_read_slot]) begin
      loader_cur_d = push_load_entry;
    end
    loader_next_d = load_entry(slot_desc_q[read_next_slot].tag, slot_geom_q[read_next_slot]);
    if (slot_push[read_next_slot]) begin
      loader_next_d = push_load_entry;
    end
  end

  always_ff @(posedge clk) begin
    loader_cur_q <= loader_cur_d;
    loader_next_q <= loader_next_d;
    ctrl_next_q.desc <= slot_desc_q[loader_ring_job_slot];
    ctrl_next_q.geom <= slot_geom_q[loader_ring_job_slot];
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      ring_loader_slot_tag[i] = slot_desc_q[i].tag;
    end
  end

  assign ring_loader_slot_done = slot_done_q;
  assign ring_slot_abort = slot_abort_q;
  assign ring_loader_reserved = reserved_q;
  assign ring_loader_tail = tail_q;
  assign ring_loader_cur = loader_cur_q;
  assign ring_loader_next = loader_next_q;
  assign ring_ctrl_next = ctrl_next_q;
  assign ring_apb_full = ring_full;
  assign ring_apb_used = ring_used;

endmodule
