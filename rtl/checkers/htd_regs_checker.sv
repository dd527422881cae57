// Assertions for the APB slave, the job ring and the completion FIFO.

module htd_regs_checker
  import htd_pkg::*;
  import htd_regs_pkg::*;
#(
    localparam int unsigned COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic reset_regs_in_service,

    // APB4 SLAVE
    input logic                        apb_psel,
    input logic                        apb_penable,
    input logic                        apb_pwrite,
    input logic [  APB_ADDR_WIDTH-1:0] apb_paddr,
    input logic [  APB_DATA_WIDTH-1:0] apb_pwdata,
    input logic [APB_DATA_WIDTH/8-1:0] apb_pstrb,
    input logic [                 2:0] apb_pprot,
    input logic                        apb_pready,
    input logic [  APB_DATA_WIDTH-1:0] apb_prdata,
    input logic                        apb_pslverr,
    input logic                        irq,

    // JOB RING
    input tag_t  [QUEUE_DEPTH-1:0] ring_loader_slot_tag,
    input logic  [QUEUE_DEPTH-1:0] ring_loader_slot_done,
    input logic  [QUEUE_DEPTH-1:0] ring_slot_abort,
    input qptr_t                   ring_loader_tail,

    // FINISH EVENTS
    input load_event_t loader_ring_event,
    input logic    ctrl_ring_finish_valid,
    input finish_t ctrl_ring_finish,
    input logic    output_ring_finish_valid,
    input finish_t output_ring_finish,
    input logic    ctrl_ring_decide_valid,
    input slot_t   ctrl_ring_decide_slot,

    // STATISTICS
    input logic siso_regs_busy,
    input logic ctrl_regs_half_done,

    // INTERNAL
    input logic                          push_fire,
    input logic                          retire_fire,
    input logic                          comp_push_valid,
    input logic                          comp_push_ready,
    input completion_t                   comp_push_data,
    input logic                          comp_pop_valid,
    input logic                          comp_pop_ready,
    input completion_t                   comp_pop_data,
    input logic        [COUNT_WIDTH-1:0] comp_count,

    // JOB RING INTERNAL
    input qptr_t                    head_q,
    input desc_t [ QUEUE_DEPTH-1:0] slot_desc_q,
    input logic  [ QUEUE_DEPTH-1:0] slot_decided_q,
    input logic                     abort_match,
    input logic  [2**TAG_WIDTH-1:0] reserved_q
);

  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset of the unit synchronously.

  localparam int unsigned SEQ_WIDTH = 32;
  localparam int unsigned NUM_TAGS = 2 ** TAG_WIDTH;
  localparam int unsigned BYTE_OFFSET_WIDTH = $clog2(APB_DATA_WIDTH / 8);

  typedef logic [SEQ_WIDTH-1:0] seq_t;
  typedef logic [APB_ADDR_WIDTH-1:0] addr_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // REGISTER MAP
  localparam addr_t OFFSET_ID = 12'h000;
  localparam addr_t OFFSET_CONFIG = 12'h004;
  localparam addr_t OFFSET_STATUS = 12'h008;
  localparam addr_t OFFSET_IRQ_ENABLE = 12'h00C;
  localparam addr_t OFFSET_DESC_K = 12'h010;
  localparam addr_t OFFSET_DESC_F = 12'h014;
  localparam addr_t OFFSET_DESC_CRC = 12'h018;
  localparam addr_t OFFSET_DESC_PUSH = 12'h01C;
  localparam addr_t OFFSET_LEVEL = 12'h020;
  localparam addr_t OFFSET_COMPLETION = 12'h024;
  localparam addr_t OFFSET_ABORT = 12'h028;
  localparam addr_t OFFSET_STAT_FIRST = 12'h040;
  localparam addr_t OFFSET_STAT_LAST = 12'h05C;
  localparam addr_t OFFSET_STAT_CLEAR = 12'h060;
  localparam logic [APB_DATA_WIDTH-1:0] ID_VALUE = 32'h4854_4443;


  function automatic logic same_word(addr_t address, addr_t offset);
    return (address >> BYTE_OFFSET_WIDTH) == (offset >> BYTE_OFFSET_WIDTH);
  endfunction

  // The package's ranges, each read as a list of multiples of its step
  function automatic logic lte_block_size(blk_len_t k);
    logic legal;
    legal = 1'b0;
    for (int unsigned r = 0; r < K_RANGES; r++) begin
      if ((int'(k) >= k_range_first(
              r
          )) && (int'(k) <= k_range_last(
              r
          )) && ((int'(k) % (1 << k_range_step_log2(
              r
          ))) == 0)) begin
        legal = 1'b1;
      end
    end
    return legal;
  endfunction

  function automatic logic descriptor_illegal(blk_len_t k, blk_len_t f1, blk_len_t f2);
    return !lte_block_size(k) || !f1[0] || f2[0] || (f1 >= k) || (f2 >= k);
  endfunction

  // RING VIEW
  qptr_t ring_used;
  slot_t head_slot;
  slot_t tail_slot;
  logic [QUEUE_DEPTH-1:0] slot_live;
  logic apb_access;

  assign ring_used  = ring_loader_tail - head_q;
  assign head_slot  = head_q[SLOT_WIDTH-1:0];
  assign tail_slot  = ring_loader_tail[SLOT_WIDTH-1:0];
  assign apb_access = apb_psel && apb_penable;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      slot_live[i] = ({1'b0, slot_t'(slot_t'(i) - head_slot)} < ring_used);
    end
  end

  // LOADER EVENT
  logic loader_finish_valid;
  finish_t loader_finish;

  assign loader_finish_valid = loader_ring_event.finish_valid;
  assign loader_finish = loader_ring_event.finish;

  // ACCESS DECODE
  logic   apb_transfer;
  logic   apb_write_transfer;
  logic   apb_read_transfer;
  logic   apb_full_strobe;
  logic   at_id;
  logic   at_config;
  logic   at_status;
  logic   at_level;
  logic   at_irq_enable;
  logic   at_desc_k;
  logic   at_desc_f;
  logic   at_desc_crc;
  logic   at_completion;
  logic   at_desc_push;
  logic   at_abort;
  logic   at_stat_clear;
  logic   map_read_write;
  logic   map_read_only;
  logic   map_command;
  logic   map_stat;
  logic   push_write;
  logic   push_accepted;
  logic   completion_pop;
  logic   expected_error;
  count_t expected_slots_q;
  count_t expected_completions_q;

  assign apb_transfer = apb_access && apb_pready;
  assign apb_write_transfer = apb_transfer && apb_pwrite;
  assign apb_read_transfer = apb_transfer && !apb_pwrite;
  assign apb_full_strobe = &apb_pstrb;
  assign at_id = same_word(apb_paddr, OFFSET_ID);
  assign at_config = same_word(apb_paddr, OFFSET_CONFIG);
  assign at_status = same_word(apb_paddr, OFFSET_STATUS);
  assign at_level = same_word(apb_paddr, OFFSET_LEVEL);
  assign at_completion = same_word(apb_paddr, OFFSET_COMPLETION);
  assign at_irq_enable = same_word(apb_paddr, OFFSET_IRQ_ENABLE);
  assign at_desc_k = same_word(apb_paddr, OFFSET_DESC_K);
  assign at_desc_f = same_word(apb_paddr, OFFSET_DESC_F);
  assign at_desc_crc = same_word(apb_paddr, OFFSET_DESC_CRC);
  assign at_desc_push = same_word(apb_paddr, OFFSET_DESC_PUSH);
  assign at_abort = same_word(apb_paddr, OFFSET_ABORT);
  assign at_stat_clear = same_word(apb_paddr, OFFSET_STAT_CLEAR);
  assign map_stat = ((apb_paddr >> BYTE_OFFSET_WIDTH) >= (OFFSET_STAT_FIRST >> BYTE_OFFSET_WIDTH))
      && ((apb_paddr >> BYTE_OFFSET_WIDTH) <= (OFFSET_STAT_LAST >> BYTE_OFFSET_WIDTH));
  assign map_read_write = at_status || at_irq_enable || at_desc_k || at_desc_f || at_desc_crc;
  assign map_read_only = at_id || at_config || at_level || at_completion || map_stat;
  assign map_command = at_desc_push || at_abort || at_stat_clear;

  // These levels count from the register accesses alone. A push is taken with
  // full strobes and a free slot, and a COMPLETION read pops when a completion
  // waits.
  assign push_write = apb_write_transfer && at_desc_push && apb_full_strobe;
  assign push_accepted = push_write && (expected_slots_q != COUNT_WIDTH'(QUEUE_DEPTH));
  assign completion_pop = apb_read_transfer && at_completion && (expected_completions_q != '0);
  assign expected_error = !(map_read_write || map_read_only || map_command)
      || (apb_pwrite && map_read_only)
      || (apb_pwrite && map_command && !apb_full_strobe)
      || (push_write && !push_accepted)
      || (!apb_pwrite && at_completion && (expected_completions_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_slots_q <= '0;
      expected_completions_q <= '0;
    end else begin
      if (push_accepted != retire_fire) begin
        expected_slots_q <= push_accepted ? expected_slots_q + 1'b1 : expected_slots_q - 1'b1;
      end
      if (retire_fire != completion_pop) begin
        expected_completions_q <= retire_fire ? expected_completions_q + 1'b1
            : expected_completions_q - 1'b1;
      end
    end
  end

  // APB PROTOCOL
  a_apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  // An access phase held by a low apb_pready, as through a reset, goes on in the next cycle.
  a_apb_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> $past(
      apb_psel && !apb_penable
  ) || $past(
      apb_access && !apb_pready
  ));

  a_apb_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ));

  a_apb_write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_access && apb_pwrite) |-> $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  a_apb_ready_outside_reset :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready && !irq);

  a_not_in_service_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reset_regs_in_service);

  // An access in the first cycle after the release of the reset is served.
  a_in_service_after_reset :
  assert property (@(posedge clk) rst_n |-> reset_regs_in_service);

  // REGISTER RESPONSE
  config_reg_t expected_config;
  level_reg_t  expected_level;
  status_reg_t read_status;

  always_comb begin
    expected_config = '0;
    expected_config.num_siso = CONFIG_NUM_SISO_WIDTH'(NUM_SISO);
    expected_config.window_len = CONFIG_WINDOW_LEN_WIDTH'(WINDOW_LEN);
    expected_config.llr_width = CONFIG_LLR_WIDTH_WIDTH'(LLR_WIDTH);
    expected_config.slots = CONFIG_SLOTS_WIDTH'(QUEUE_DEPTH);
    expected_level = '0;
    expected_level.slots = expected_slots_q;
    expected_level.completions = expected_completions_q;
  end

  assign read_status = apb_prdata;

  a_apb_error_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_transfer |-> (apb_pslverr == expected_error));

  a_read_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_read_transfer && at_id |-> (apb_prdata == ID_VALUE));

  a_read_config :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_read_transfer && at_config |-> (apb_prdata == expected_config));

  a_read_write_only_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_read_transfer && map_command |-> (apb_prdata == '0));

  a_read_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_read_transfer && at_level |-> (apb_prdata == expected_level));

  a_read_status_available :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_read_transfer && at_status |->
      (read_status.comp_available == (expected_completions_q != '0))
      && (read_status.reserved_top == '0) && (read_status.reserved_low == '0));

  // RING INVARIANTS
  a_ring_level :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= qptr_t'(QUEUE_DEPTH));

  a_done_on_live_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_loader_slot_done & ~slot_live) == '0);

  a_abort_on_live_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_slot_abort & ~slot_live) == '0);

  a_decided_on_live_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_decided_q & ~slot_live) == '0);

  a_ring_level_as_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_WIDTH'(ring_used) == expected_slots_q);

  // COMPLETION STATUS
  // A job completes with the status of its finish, except that an input error
  // applied to a slot that an abort has marked completes ABORTED.
  job_status_e [QUEUE_DEPTH-1:0] job_status_q;
  job_status_e loader_status;

  assign loader_status = ((loader_finish.status == STATUS_INPUT_ERROR)
      && ring_slot_abort[loader_finish.slot]) ? STATUS_ABORTED : loader_finish.status;

  // TAG RESERVATIONS
  // The loader reserves a tag at the finish of a queued job that it aborts,
  // and an input error applied to a queued job that an abort has marked
  // reserves the job's tag. The drop of a stale packet ends the reservation
  // of its tag, and the first beat placed into the expected job ends every
  // reservation. A reservation outlives the end of its own tag in one cycle.
  logic [NUM_TAGS-1:0] reserved_tags_q;
  tag_t loader_job_tag;
  logic reservation_start;

  assign loader_job_tag = slot_desc_q[loader_finish.slot].tag;
  assign reservation_start = loader_ring_event.reserve_valid
      || (loader_finish_valid && loader_ring_event.finish_queued
          && (loader_finish.status == STATUS_INPUT_ERROR) && ring_slot_abort[loader_finish.slot]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_tags_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (reservation_start && (loader_job_tag == tag_t'(t))) begin
          reserved_tags_q[t] <= 1'b1;
        end else if (loader_ring_event.free_all
            || (loader_ring_event.free_valid && (loader_ring_event.free_tag == tag_t'(t)))) begin
          reserved_tags_q[t] <= 1'b0;
        end
      end
    end
  end

  a_reservations_as_events :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q == reserved_tags_q);

  // The loader reports a reservation only with the finish of a queued job
  // that it aborts, the end of one reservation only with an unknown packet,
  // and never a reservation and the end of every reservation together.
  a_reserve_with_queued_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_ring_event.reserve_valid |->
      loader_finish_valid && (loader_finish.status == STATUS_ABORTED)
      && loader_ring_event.finish_queued);

  a_free_with_unknown_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_ring_event.free_valid |-> loader_ring_event.unknown_packet);

  a_free_all_without_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_ring_event.free_all |-> !(loader_finish_valid && loader_ring_event.finish_queued));

  // PUSH VALIDATION AND RETIRE
  // A pushed job is rejected, and so finished at once, when its descriptor
  // breaks a rule or its tag is reserved as the push starts or becomes
  // reserved in the push cycle.
  logic [QUEUE_DEPTH-1:0] job_finished_q;
  logic [QUEUE_DEPTH-1:0] job_finished;
  logic push_accepted_q;
  slot_t push_slot_q;
  logic push_tag_reserved_q;
  logic push_rejected;
  desc_push_reg_t push_word;
  desc_t pushed_desc;
  logic pushed_illegal;

  assign push_word = apb_pwdata;
  assign pushed_desc = slot_desc_q[push_slot_q];
  assign pushed_illegal = descriptor_illegal(pushed_desc.k, pushed_desc.f1, pushed_desc.f2);
  assign push_rejected = push_accepted_q && (pushed_illegal || push_tag_reserved_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_accepted_q <= 1'b0;
      push_slot_q <= '0;
      push_tag_reserved_q <= 1'b0;
    end else begin
      push_accepted_q <= push_accepted;
      if (push_accepted) begin
        push_slot_q <= tail_slot;
        push_tag_reserved_q <= reserved_tags_q[push_word.tag]
            || (reservation_start && (loader_job_tag == push_word.tag));
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      job_finished[i] = job_finished_q[i] || (push_rejected && (push_slot_q == slot_t'(i)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_finished_q <= '0;
      job_status_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (retire_fire && (head_slot == slot_t'(i))) begin
          job_finished_q[i] <= 1'b0;
        end else if (loader_finish_valid && (loader_finish.slot == slot_t'(i))) begin
          job_finished_q[i] <= 1'b1;
          job_status_q[i]   <= loader_status;
        end else if (ctrl_ring_finish_valid && (ctrl_ring_finish.slot == slot_t'(i))) begin
          job_finished_q[i] <= 1'b1;
          job_status_q[i]   <= ctrl_ring_finish.status;
        end else if (output_ring_finish_valid && (output_ring_finish.slot == slot_t'(i))) begin
          job_finished_q[i] <= 1'b1;
          job_status_q[i]   <= output_ring_finish.status;
        end else if (push_rejected && (push_slot_q == slot_t'(i))) begin
          job_finished_q[i] <= 1'b1;
          job_status_q[i]   <= STATUS_REJECTED;
        end
      end
    end
  end

  a_push_reject_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_accepted_q |-> (ring_loader_slot_done[push_slot_q] == push_rejected));

  // The oldest job leaves for the FIFO as soon as it is finished and the FIFO
  // has room, and at no other time.
  a_retire_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire == ((expected_slots_q != '0) && job_finished[head_slot]
      && (expected_completions_q != COUNT_WIDTH'(QUEUE_DEPTH))));

  // FINISH AND DECIDE TARGETS
  a_loader_finish_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_finish_valid |->
      slot_live[loader_finish.slot] && !ring_loader_slot_done[loader_finish.slot]);

  a_ctrl_finish_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_ring_finish_valid |->
      slot_live[ctrl_ring_finish.slot] && !ring_loader_slot_done[ctrl_ring_finish.slot]);

  a_output_finish_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    output_ring_finish_valid |->
      slot_live[output_ring_finish.slot] && !ring_loader_slot_done[output_ring_finish.slot]);

  a_loader_ctrl_finish_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loader_finish_valid && ctrl_ring_finish_valid) |->
      (loader_finish.slot != ctrl_ring_finish.slot));

  a_loader_output_finish_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loader_finish_valid && output_ring_finish_valid) |->
      (loader_finish.slot != output_ring_finish.slot));

  a_ctrl_output_finish_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctrl_ring_finish_valid && output_ring_finish_valid) |->
      (ctrl_ring_finish.slot != output_ring_finish.slot));

  a_decide_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_ring_decide_valid |->
      slot_live[ctrl_ring_decide_slot] && !ring_loader_slot_done[ctrl_ring_decide_slot]);

  // ABORT AND DECISION
  a_abort_not_decided :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_slot_abort & slot_decided_q) == '0);

  a_decide_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_ring_decide_valid |-> !ring_slot_abort[ctrl_ring_decide_slot]);

  // An input error may meet an abort written in the cycle in which the loader
  // decided it, and the job then completes ABORTED.
  a_loader_finish_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_finish_valid && ring_slot_abort[loader_finish.slot] |->
      (loader_finish.status == STATUS_ABORTED) || (loader_finish.status == STATUS_INPUT_ERROR));

  a_retire_status_as_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire |-> (comp_push_data.status == ((push_rejected && (push_slot_q == head_slot)) ?
      STATUS_REJECTED : job_status_q[head_slot])));

  a_ctrl_finish_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_ring_finish_valid && ring_slot_abort[ctrl_ring_finish.slot] |->
      (ctrl_ring_finish.status == STATUS_ABORTED));

  a_output_finish_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    output_ring_finish_valid && ring_slot_abort[output_ring_finish.slot] |->
      (output_ring_finish.status == STATUS_ABORTED));

  // ABORT TARGET
  // An abort write marks the oldest job with its tag, counted from the head,
  // that is still open: not done, not finishing, not aborted and not decided,
  // a decision of the same cycle included.
  logic abort_write;
  tag_t abort_write_tag;
  logic [QUEUE_DEPTH-1:0] slot_finishing;
  logic [QUEUE_DEPTH-1:0] slot_open;
  logic abort_found;
  slot_t abort_target;
  logic [QUEUE_DEPTH-1:0] abort_target_onehot;
  logic [QUEUE_DEPTH-1:0] abort_newly_set;

  assign abort_write = apb_write_transfer && at_abort && apb_full_strobe;
  assign abort_write_tag = apb_pwdata[TAG_WIDTH-1:0];

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      slot_finishing[i] = (loader_finish_valid && (loader_finish.slot == slot_t'(i)))
          || (ctrl_ring_finish_valid && (ctrl_ring_finish.slot == slot_t'(i)))
          || (output_ring_finish_valid && (output_ring_finish.slot == slot_t'(i)));
      slot_open[i] = slot_live[i] && !ring_loader_slot_done[i] && !slot_finishing[i]
          && !ring_slot_abort[i] && !slot_decided_q[i]
          && !(ctrl_ring_decide_valid && (ctrl_ring_decide_slot == slot_t'(i)));
    end
    abort_found  = 1'b0;
    abort_target = '0;
    for (int unsigned age = 0; age < QUEUE_DEPTH; age++) begin
      slot_t slot;
      slot = head_slot + slot_t'(age);
      if (!abort_found && slot_open[slot] && (slot_desc_q[slot].tag == abort_write_tag)) begin
        abort_found  = 1'b1;
        abort_target = slot;
      end
    end
    abort_target_onehot = '0;
    abort_target_onehot[abort_target] = abort_write && abort_found;
  end

  logic [QUEUE_DEPTH-1:0] abort_target_onehot_q;
  logic [QUEUE_DEPTH-1:0] ring_slot_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_target_onehot_q <= '0;
      ring_slot_abort_q <= '0;
    end else begin
      abort_target_onehot_q <= abort_target_onehot;
      ring_slot_abort_q <= ring_slot_abort;
    end
  end

  assign abort_newly_set = ring_slot_abort & ~ring_slot_abort_q;

  a_abort_marks_oldest_open :
  assert property (@(posedge clk) disable iff (!rst_n) abort_newly_set == abort_target_onehot_q);

  a_abort_no_match_without_open_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_write |-> (abort_match == abort_found));

  a_retire_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire && ring_slot_abort[head_slot] |-> (comp_push_data.status == STATUS_ABORTED));

  // COMPLETION FIFO
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) comp_count <= COUNT_WIDTH'(QUEUE_DEPTH));

  // Only a COMPLETION read pops, and never an empty FIFO.
  a_completion_count_as_read :
  assert property (@(posedge clk) disable iff (!rst_n) comp_count == expected_completions_q);

  // JOB TRACKING
  // Every pushed job gets a sequence number. A retire must take the oldest
  // outstanding number with its own tag, which rules out lost, duplicated and
  // reordered jobs.
  seq_t push_seq_q;
  seq_t retire_seq_q;
  seq_t [QUEUE_DEPTH-1:0] ghost_seq_q;
  tag_t [QUEUE_DEPTH-1:0] ghost_tag_q;
  logic [QUEUE_DEPTH-1:0] ghost_pending_q;
  logic [QUEUE_DEPTH-1:0] tag_matches_ghost;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      tag_matches_ghost[i] = (ring_loader_slot_tag[i] == ghost_tag_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_seq_q <= '0;
      retire_seq_q <= '0;
      ghost_seq_q <= '0;
      ghost_tag_q <= '0;
      ghost_pending_q <= '0;
    end else begin
      if (retire_fire) begin
        retire_seq_q <= retire_seq_q + 1'b1;
        ghost_pending_q[head_slot] <= 1'b0;
      end
      if (push_accepted) begin
        push_seq_q <= push_seq_q + 1'b1;
        ghost_seq_q[tail_slot] <= push_seq_q;
        ghost_tag_q[tail_slot] <= push_word.tag;
        ghost_pending_q[tail_slot] <= 1'b1;
      end
    end
  end

  a_push_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_accepted |-> !ghost_pending_q[tail_slot]);

  a_retire_pending_job :
  assert property (@(posedge clk) disable iff (!rst_n) retire_fire |-> ghost_pending_q[head_slot]);

  a_retire_in_push_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire |-> (ghost_seq_q[head_slot] == retire_seq_q));

  a_retire_own_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire |-> (comp_push_data.tag == ghost_tag_q[head_slot]));

  a_slot_tag_as_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ghost_pending_q & ~tag_matches_ghost) == '0);

  a_outstanding_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
    (push_seq_q - retire_seq_q) == SEQ_WIDTH'(ring_used));

  a_pending_matches_live :
  assert property (@(posedge clk) disable iff (!rst_n) ghost_pending_q == slot_live);

  // COMPLETION reads return the completions in the order they entered the FIFO.
  completion_t [QUEUE_DEPTH-1:0] ghost_comp_q;
  slot_t ghost_comp_write_q;
  slot_t ghost_comp_read_q;
  completion_t ghost_comp_head;
  completion_reg_t expected_completion;

  assign ghost_comp_head = ghost_comp_q[ghost_comp_read_q];

  always_comb begin
    expected_completion = '0;
    expected_completion.tag = ghost_comp_head.tag;
    expected_completion.status = ghost_comp_head.status;
    expected_completion.halves = ghost_comp_head.halves;
    expected_completion.crc_pass = ghost_comp_head.crc_pass;
    expected_completion.stop = ghost_comp_head.stop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_comp_q <= '0;
      ghost_comp_write_q <= '0;
      ghost_comp_read_q <= '0;
    end else begin
      if (retire_fire) begin
        ghost_comp_q[ghost_comp_write_q] <= comp_push_data;
        ghost_comp_write_q <= ghost_comp_write_q + 1'b1;
      end
      if (completion_pop) begin
        ghost_comp_read_q <= ghost_comp_read_q + 1'b1;
      end
    end
  end

  a_completion_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    completion_pop |-> (apb_prdata == expected_completion));

  // verilator lint_off UNUSEDSIGNAL
  // Ports kept for a uniform checker interface.
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot, pushed_desc, loader_ring_event, loader_finish,
                           ctrl_ring_finish, output_ring_finish, read_status, push_word,
                           siso_regs_busy, ctrl_regs_half_done, push_fire, comp_push_valid,
                           comp_push_ready, comp_pop_valid, comp_pop_ready, comp_pop_data};
  // verilator lint_on UNUSEDSIGNAL

endmodule
