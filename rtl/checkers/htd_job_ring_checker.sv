// Assertions on the slot entries and the registered read ports of the job ring.

module htd_job_ring_checker
  import htd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PUSH
    input logic  apb_ring_push_valid,
    input desc_t apb_ring_push_desc,

    // READ PORTS
    input slot_t       loader_ring_read_slot,
    input load_entry_t ring_loader_cur,
    input load_entry_t ring_loader_next,
    input slot_t       loader_ring_job_slot,
    input slot_entry_t ring_ctrl_next,

    // INTERNAL
    input qptr_t                   head_q,
    input qptr_t                   tail_q,
    input desc_t [QUEUE_DEPTH-1:0] slot_desc_q,
    input geom_t [QUEUE_DEPTH-1:0] slot_geom_q
);

  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset of the unit synchronously.

  // PARALLELISM RULE
  // P is the largest power of two up to the SISO count that leaves an even
  // segment of at least 32 positions, and 1 when none does.
  function automatic geom_t expected_geometry(blk_len_t k);
    int unsigned parallel;
    log2p_t log2_parallel;
    int unsigned segment;
    geom_t geom;
    parallel = 1;
    log2_parallel = '0;
    for (int unsigned n = 1; (1 << n) <= NUM_SISO; n++) begin
      if ((int'(k) % (2 << n) == 0) && (int'(k) / (1 << n) >= 32)) begin
        parallel = 1 << n;
        log2_parallel = log2p_t'(n);
      end
    end
    segment = int'(k) / parallel;
    geom.log2p = log2_parallel;
    geom.seg_len = blk_len_t'(segment);
    geom.last_step = step_t'(segment / 2 - 1);
    return geom;
  endfunction

  // RING VIEW
  qptr_t ring_used;
  slot_t head_slot;
  slot_t tail_slot;
  logic [QUEUE_DEPTH-1:0] slot_live;
  load_entry_t [QUEUE_DEPTH-1:0] stored_load_entry;
  slot_entry_t [QUEUE_DEPTH-1:0] stored_entry;

  assign ring_used = tail_q - head_q;
  assign head_slot = head_q[SLOT_WIDTH-1:0];
  assign tail_slot = tail_q[SLOT_WIDTH-1:0];

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      slot_live[i] = ({1'b0, slot_t'(slot_t'(i) - head_slot)} < ring_used);
      stored_load_entry[i].tag = slot_desc_q[i].tag;
      stored_load_entry[i].log2p = slot_geom_q[i].log2p;
      stored_load_entry[i].seg_len = slot_geom_q[i].seg_len;
      stored_entry[i].desc = slot_desc_q[i];
      stored_entry[i].geom = slot_geom_q[i];
    end
  end

  // SLOT ENTRIES
  a_push_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_ring_push_valid |-> !slot_live[tail_slot]);

  a_push_stored :
  assert property (@(posedge clk) disable iff (!rst_n) apb_ring_push_valid |=> (slot_desc_q[$past(
      tail_slot
  )] == $past(
      apb_ring_push_desc
  )));

  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
    a_live_entry_stable :
    assert property (@(posedge clk) disable iff (!rst_n) slot_live[slot] |=> $stable(
        stored_entry[slot]
    ));

    a_geometry_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_live[slot] |->
        (slot_geom_q[slot] == expected_geometry(
        slot_desc_q[slot].k
    )));
  end

  // READ PORTS
  // A loader port shows, one cycle after the loader names a slot, what that
  // slot holds then, so a push into the slot in between is seen at once.
  a_loader_cur_port :
  assert property (@(posedge clk) disable iff (!rst_n) ring_loader_cur == stored_load_entry[$past(
      loader_ring_read_slot
  )]);

  a_loader_next_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_loader_next == stored_load_entry[slot_t'($past(
      loader_ring_read_slot
  )+1'b1)]);

  // The controller port shows the entry of a slot that was live when it was named.
  a_ctrl_next_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_live[loader_ring_job_slot] |=>
      (ring_ctrl_next == stored_entry[$past(
      loader_ring_job_slot
  )]));

endmodule
