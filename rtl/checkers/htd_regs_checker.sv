// Assertions for the APB slave, the job ring and the completion FIFO.

module htd_regs_checker
  import htd_pkg::*;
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
    input desc_t [QUEUE_DEPTH-1:0] regs_slot_desc,
    input logic  [QUEUE_DEPTH-1:0] regs_slot_done,
    input logic  [QUEUE_DEPTH-1:0] regs_slot_abort,
    input qptr_t                   regs_q_head,
    input qptr_t                   regs_q_tail,

    // FINISH EVENTS
    input logic    loader_regs_finish_valid,
    input finish_t loader_regs_finish,
    input logic    ctrl_regs_finish_valid,
    input finish_t ctrl_regs_finish,
    input logic    output_regs_finish_valid,
    input finish_t output_regs_finish,
    input logic    ctrl_regs_decide_valid,
    input slot_t   ctrl_regs_decide_slot,

    // LOADER EVENTS
    input logic loader_regs_reserve_valid,
    input tag_t loader_regs_reserve_tag,
    input logic loader_regs_free_valid,
    input tag_t loader_regs_free_tag,
    input logic loader_regs_free_all,
    input logic loader_regs_unknown_packet,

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
    input logic        [QUEUE_DEPTH-1:0] slot_decided_q
);

  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset of the unit synchronously.

  localparam int unsigned SEQ_WIDTH = 32;

  typedef logic [SEQ_WIDTH-1:0] seq_t;

  // RING VIEW
  qptr_t ring_used;
  slot_t head_slot;
  slot_t tail_slot;
  logic [QUEUE_DEPTH-1:0] slot_live;
  logic apb_access;

  assign ring_used  = regs_q_tail - regs_q_head;
  assign head_slot  = regs_q_head[SLOT_WIDTH-1:0];
  assign tail_slot  = regs_q_tail[SLOT_WIDTH-1:0];
  assign apb_access = apb_psel && apb_penable;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      slot_live[i] = ({1'b0, slot_t'(slot_t'(i) - head_slot)} < ring_used);
    end
  end

  // APB PROTOCOL
  a_apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  a_apb_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> $past(
      apb_psel && !apb_penable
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

  a_apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_access);

  a_apb_no_read_data_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> (apb_prdata == '0));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready && !irq);

  a_not_in_service_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reset_regs_in_service);

  // An access in the first cycle after the release of the reset is served.
  a_in_service_after_reset :
  assert property (@(posedge clk) rst_n |-> reset_regs_in_service);

  // RING INVARIANTS
  a_ring_level :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= qptr_t'(QUEUE_DEPTH));

  a_done_on_live_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_slot_done & ~slot_live) == '0);

  a_abort_on_live_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_slot_abort & ~slot_live) == '0);

  a_decided_on_live_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_decided_q & ~slot_live) == '0);

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_fire |-> (ring_used != qptr_t'(QUEUE_DEPTH)));

  a_retire_done_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire |-> (ring_used != '0) && regs_slot_done[head_slot]);

  // FINISH AND DECIDE TARGETS
  a_loader_finish_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_regs_finish_valid |->
      slot_live[loader_regs_finish.slot] && !regs_slot_done[loader_regs_finish.slot]);

  a_ctrl_finish_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_regs_finish_valid |->
      slot_live[ctrl_regs_finish.slot] && !regs_slot_done[ctrl_regs_finish.slot]);

  a_output_finish_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    output_regs_finish_valid |->
      slot_live[output_regs_finish.slot] && !regs_slot_done[output_regs_finish.slot]);

  a_loader_ctrl_finish_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loader_regs_finish_valid && ctrl_regs_finish_valid) |->
      (loader_regs_finish.slot != ctrl_regs_finish.slot));

  a_loader_output_finish_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loader_regs_finish_valid && output_regs_finish_valid) |->
      (loader_regs_finish.slot != output_regs_finish.slot));

  a_ctrl_output_finish_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctrl_regs_finish_valid && output_regs_finish_valid) |->
      (ctrl_regs_finish.slot != output_regs_finish.slot));

  a_decide_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_regs_decide_valid |->
      slot_live[ctrl_regs_decide_slot] && !regs_slot_done[ctrl_regs_decide_slot]);

  // ABORT AND DECISION
  a_abort_not_decided :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_slot_abort & slot_decided_q) == '0);

  a_decide_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_regs_decide_valid |-> !regs_slot_abort[ctrl_regs_decide_slot]);

  a_loader_finish_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    loader_regs_finish_valid && regs_slot_abort[loader_regs_finish.slot] |->
      (loader_regs_finish.status == STATUS_ABORTED));

  a_ctrl_finish_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_regs_finish_valid && regs_slot_abort[ctrl_regs_finish.slot] |->
      (ctrl_regs_finish.status == STATUS_ABORTED));

  a_output_finish_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    output_regs_finish_valid && regs_slot_abort[output_regs_finish.slot] |->
      (output_regs_finish.status == STATUS_ABORTED));

  a_retire_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire && regs_slot_abort[head_slot] |-> (comp_push_data.status == STATUS_ABORTED));

  // COMPLETION FIFO
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) comp_count <= COUNT_WIDTH'(QUEUE_DEPTH));

  a_fifo_push_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire |-> comp_push_valid && comp_push_ready);

  a_fifo_pop_only_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) comp_pop_valid |-> (comp_count != '0));

  // JOB TRACKING
  // Every pushed job gets a sequence number. A retire must take the oldest
  // outstanding number with its own tag, which rules out lost, duplicated and
  // reordered jobs.
  seq_t push_seq_q;
  seq_t retire_seq_q;
  seq_t [QUEUE_DEPTH-1:0] ghost_seq_q;
  tag_t [QUEUE_DEPTH-1:0] ghost_tag_q;
  logic [QUEUE_DEPTH-1:0] ghost_pending_q;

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
      if (push_fire) begin
        push_seq_q <= push_seq_q + 1'b1;
        ghost_seq_q[tail_slot] <= push_seq_q;
        ghost_tag_q[tail_slot] <= apb_pwdata[TAG_WIDTH-1:0];
        ghost_pending_q[tail_slot] <= 1'b1;
      end
    end
  end

  a_push_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> !ghost_pending_q[tail_slot]);

  a_retire_pending_job :
  assert property (@(posedge clk) disable iff (!rst_n) retire_fire |-> ghost_pending_q[head_slot]);

  a_retire_in_push_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire |-> (ghost_seq_q[head_slot] == retire_seq_q));

  a_retire_own_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_fire |-> (comp_push_data.tag == ghost_tag_q[head_slot]));

  a_outstanding_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
    (push_seq_q - retire_seq_q) == SEQ_WIDTH'(ring_used));

  a_pending_matches_live :
  assert property (@(posedge clk) disable iff (!rst_n) ghost_pending_q == slot_live);

  // Completions leave the FIFO exactly as they entered it.
  completion_t [QUEUE_DEPTH-1:0] ghost_comp_q;
  slot_t ghost_comp_write_q;
  slot_t ghost_comp_read_q;
  logic comp_pop_fire;

  assign comp_pop_fire = comp_pop_valid && comp_pop_ready;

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
      if (comp_pop_fire) begin
        ghost_comp_read_q <= ghost_comp_read_q + 1'b1;
      end
    end
  end

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_pop_fire |-> (comp_pop_data == ghost_comp_q[ghost_comp_read_q]));

  // verilator lint_off UNUSEDSIGNAL
  // Ports kept for a uniform checker interface.
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot, regs_slot_desc, loader_regs_reserve_valid,
                           loader_regs_reserve_tag, loader_regs_free_valid,
                           loader_regs_free_tag, loader_regs_free_all,
                           loader_regs_unknown_packet, siso_regs_busy, ctrl_regs_half_done,
                           loader_regs_finish, ctrl_regs_finish, output_regs_finish};
  // verilator lint_on UNUSEDSIGNAL

endmodule
