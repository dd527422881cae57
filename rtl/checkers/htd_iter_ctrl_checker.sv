// Assertions on the half-iteration sequencing of the iteration controller.

module htd_iter_ctrl_checker
  import htd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          loader_ctrl_job_valid,
    input logic                          ctrl_loader_job_ready,
    input slot_t                         loader_ctrl_job_slot,
    input side_t                         loader_ctrl_job_side,
    input slot_entry_t                   ring_ctrl_next,
    // verilator lint_off UNUSEDSIGNAL
    // The buffer of the next job is not known before its start.
    input job_cfg_t                      ctrl_next_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          ctrl_next_setup,
    input logic                          next_valid_q,
    input job_cfg_t                      ctrl_job_cfg,
    input logic                          ctrl_job_start,
    input half_cfg_t                     ctrl_half_cfg,
    input logic                          ctrl_half_start,
    input logic                          ctrl_dp_flush,
    input logic                          agu_ctrl_ready,
    input logic                          ext_ctrl_half_done,
    input logic                          ctrl_ring_decide_valid,
    input slot_t                         ctrl_ring_decide_slot,
    input logic        [QUEUE_DEPTH-1:0] ring_slot_abort,
    input hd_state_e   [NUM_HD_BUFS-1:0] ext_buf_state,
    input logic                          ctrl_ext_alloc_valid,
    input hd_buf_t                       ctrl_ext_alloc_buf,
    input logic                          ctrl_ext_close_valid,
    input hd_buf_t                       ctrl_ext_close_buf,
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot and the abort flag of the record are checked.
    input job_rec_t                      ctrl_ext_close_rec,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          ctrl_crc_final_valid
);

  logic half_running_q;
  logic decided_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_running_q <= 1'b0;
      decided_q <= 1'b0;
    end else begin
      if (ctrl_half_start) begin
        half_running_q <= 1'b1;
      end else if (ext_ctrl_half_done || ctrl_dp_flush) begin
        half_running_q <= 1'b0;
      end
      if (ctrl_job_start) begin
        decided_q <= 1'b0;
      end else if (ctrl_ring_decide_valid) begin
        decided_q <= 1'b1;
      end
    end
  end

  // SEQUENCING
  a_half_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_half_start |-> !half_running_q);

  a_job_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_job_start |-> !half_running_q);

  a_half_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_half_start |-> (ctrl_half_cfg.half <= half_count_t'({ctrl_job_cfg.desc.iter_m1, 1'b1})));

  a_decide_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_ring_decide_valid |-> !decided_q);

  // The controller does not wait for the AGU setup, which ends before half 0 does.
  a_interleaved_half_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_half_start && ctrl_half_cfg.interleaved |-> agu_ctrl_ready);

  a_no_half_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_half_start && !ctrl_job_start |-> !decided_q);

  // ABORT
  // A job is either decided or aborted, and its buffer record says which, so the
  // output unit finishes an abort-marked job ABORTED.
  a_decide_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_ring_decide_valid |-> !ring_slot_abort[ctrl_ring_decide_slot]);

  a_close_abort_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_ext_close_valid |->
      (ctrl_ext_close_rec.aborted == ring_slot_abort[ctrl_ext_close_rec.slot]));

  // CONFIGURATION STABILITY
  a_job_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (ctrl_job_cfg != $past(
      ctrl_job_cfg
  )) |-> ctrl_job_start);

  a_half_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (ctrl_half_cfg != $past(
      ctrl_half_cfg
  )) |-> ctrl_half_start);

  // BUFFER OWNERSHIP
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_ext_alloc_valid |-> (ext_buf_state[ctrl_ext_alloc_buf] == HD_FREE));

  a_close_decoding :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_ext_close_valid |-> (ext_buf_state[ctrl_ext_close_buf] == HD_DECODE));

  a_final_with_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_crc_final_valid |-> ctrl_ext_close_valid);

  // HAND-OVER
  logic take;

  assign take = loader_ctrl_job_valid && ctrl_loader_job_ready;

  // The ring registers the entry of the loader's job slot one cycle ahead, so
  // the slot must not move into the take.
  a_take_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> $stable(loader_ctrl_job_slot));

  a_take_next_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |=> ctrl_next_setup && (ctrl_next_cfg.slot == $past(
      loader_ctrl_job_slot
  )) && (ctrl_next_cfg.side == $past(
      loader_ctrl_job_side
  )));

  // While a taken job waits, its configuration agrees with the ring's entry
  // for its slot whenever the ring port shows that slot.
  a_next_cfg_entry :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid_q && ($past(
      loader_ctrl_job_slot
  ) == ctrl_next_cfg.slot) |-> (ctrl_next_cfg.desc == ring_ctrl_next.desc) &&
      (ctrl_next_cfg.log2p == ring_ctrl_next.geom.log2p) &&
      (ctrl_next_cfg.seg_len == ring_ctrl_next.geom.seg_len) &&
      (ctrl_next_cfg.last_step == ring_ctrl_next.geom.last_step));

  a_handover_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loader_ctrl_job_valid && !ctrl_loader_job_ready) |=>
      (loader_ctrl_job_valid && $stable(
      loader_ctrl_job_slot
  ) && $stable(
      loader_ctrl_job_side
  )));

endmodule
