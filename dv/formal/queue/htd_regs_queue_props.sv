// Formal environment and properties for the job ring and the completion FIFO.

// verilator lint_off UNUSEDSIGNAL
// Only the slot and tag fields of the events and completions are checked.
module htd_regs_queue_props
  import htd_pkg::*;
#(
    localparam int unsigned COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // APB4 SLAVE
    input logic                        apb_psel,
    input logic                        apb_penable,
    input logic                        apb_pwrite,
    input logic [  APB_ADDR_WIDTH-1:0] apb_paddr,
    input logic [  APB_DATA_WIDTH-1:0] apb_pwdata,
    input logic [APB_DATA_WIDTH/8-1:0] apb_pstrb,

    // JOB RING
    input tag_t  [QUEUE_DEPTH-1:0] ring_loader_slot_tag,
    input logic  [QUEUE_DEPTH-1:0] ring_loader_slot_done,
    input qptr_t                   ring_loader_tail,

    // FINISH EVENTS
    input load_event_t loader_ring_event,
    input logic        ctrl_ring_finish_valid,
    input finish_t     ctrl_ring_finish,
    input logic        output_ring_finish_valid,
    input finish_t     output_ring_finish,
    input logic        ctrl_ring_decide_valid,
    input slot_t       ctrl_ring_decide_slot,

    // INTERNAL
    input logic                          push_fire,
    input logic                          retire_fire,
    input completion_t                   comp_push_data,
    input logic                          comp_pop_valid,
    input logic                          comp_pop_ready,
    input completion_t                   comp_pop_data,
    input logic        [COUNT_WIDTH-1:0] comp_count,

    // JOB RING INTERNAL
    input qptr_t head_q
);

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_RING,
    TRACK_FIFO,
    TRACK_DELIVERED
  } track_e;

  // The solver picks the tracked push through this free signal.
  // verilator lint_off UNDRIVEN
  (* anyseq *) logic track_select;
  // verilator lint_on UNDRIVEN

  // RING VIEW
  qptr_t ring_used;
  slot_t head_slot;
  slot_t tail_slot;
  logic [QUEUE_DEPTH-1:0] slot_live;
  logic comp_pop_fire;

  assign ring_used = ring_loader_tail - head_q;
  assign head_slot = head_q[SLOT_WIDTH-1:0];
  assign tail_slot = ring_loader_tail[SLOT_WIDTH-1:0];
  assign comp_pop_fire = comp_pop_valid && comp_pop_ready;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      slot_live[i] = ({1'b0, slot_t'(slot_t'(i) - head_slot)} < ring_used);
    end
  end

  // RESET AT START
  // verilator lint_off PROCASSINIT
  // The declared value is the state the solver starts from.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end
  // verilator lint_on PROCASSINIT

  // APB PROTOCOL
  logic apb_setup_q;
  logic apb_pwrite_q;
  logic [APB_ADDR_WIDTH-1:0] apb_paddr_q;
  logic [APB_DATA_WIDTH-1:0] apb_pwdata_q;
  logic [APB_DATA_WIDTH/8-1:0] apb_pstrb_q;

  always_ff @(posedge clk) begin
    apb_setup_q  <= apb_psel && !apb_penable;
    apb_pwrite_q <= apb_pwrite;
    apb_paddr_q  <= apb_paddr;
    apb_pwdata_q <= apb_pwdata;
    apb_pstrb_q  <= apb_pstrb;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    assume (!apb_penable || apb_psel);
    if (apb_psel && apb_penable && !init_q) begin
      assume (apb_setup_q);
      assume (apb_pwrite == apb_pwrite_q);
      assume (apb_paddr == apb_paddr_q);
      assume (apb_pwdata == apb_pwdata_q);
      assume (apb_pstrb == apb_pstrb_q);
    end
  end

  // LOADER EVENT
  // The loader's event leaves a register. It finishes a job that was open in
  // the cycle before: live, not done and not finishing in that cycle, from
  // the loader's own register or another unit. The register is zero in the
  // cycle after reset.
  logic loader_finish_valid;
  finish_t loader_finish;
  logic [QUEUE_DEPTH-1:0] slot_open;
  logic [QUEUE_DEPTH-1:0] slot_open_q;

  assign loader_finish_valid = loader_ring_event.finish_valid;
  assign loader_finish = loader_ring_event.finish;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      slot_open[i] = slot_live[i] && !ring_loader_slot_done[i]
          && !(loader_finish_valid && (loader_finish.slot == slot_t'(i)))
          && !(ctrl_ring_finish_valid && (ctrl_ring_finish.slot == slot_t'(i)))
          && !(output_ring_finish_valid && (output_ring_finish.slot == slot_t'(i)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open_q <= '0;
    end else begin
      slot_open_q <= slot_open;
    end
  end

  always_comb begin
    assume (!loader_finish_valid || slot_open_q[loader_finish.slot]);
  end

  // FINISH AND DECIDE TARGETS
  always_comb begin
    if (ctrl_ring_finish_valid) begin
      assume (slot_live[ctrl_ring_finish.slot] && !ring_loader_slot_done[ctrl_ring_finish.slot]);
    end
    if (output_ring_finish_valid) begin
      assume (slot_live[output_ring_finish.slot]
        && !ring_loader_slot_done[output_ring_finish.slot]);
    end
    if (loader_finish_valid && ctrl_ring_finish_valid) begin
      assume (loader_finish.slot != ctrl_ring_finish.slot);
    end
    if (loader_finish_valid && output_ring_finish_valid) begin
      assume (loader_finish.slot != output_ring_finish.slot);
    end
    if (ctrl_ring_finish_valid && output_ring_finish_valid) begin
      assume (ctrl_ring_finish.slot != output_ring_finish.slot);
    end
    if (ctrl_ring_decide_valid) begin
      assume (slot_live[ctrl_ring_decide_slot] && !ring_loader_slot_done[ctrl_ring_decide_slot]);
    end
  end

  // TRACKED JOB
  // The tracked job has ahead_q jobs in front of it, in the ring or in the
  // FIFO. Every retire or pop in front of it takes one away, and the one
  // that finds none in front must be the tracked job.
  track_e track_q;
  tag_t   tracked_tag_q;
  slot_t  tracked_slot_q;
  qptr_t  ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= TRACK_IDLE;
      tracked_tag_q <= '0;
      tracked_slot_q <= '0;
      ahead_q <= '0;
    end else begin
      unique case (track_q)
        TRACK_IDLE: begin
          if (push_fire && track_select) begin
            track_q <= TRACK_RING;
            tracked_tag_q <= apb_pwdata[TAG_WIDTH-1:0];
            tracked_slot_q <= tail_slot;
            ahead_q <= ring_used - qptr_t'(retire_fire);
          end
        end
        TRACK_RING: begin
          if (retire_fire) begin
            if (ahead_q == '0) begin
              track_q <= TRACK_FIFO;
              ahead_q <= qptr_t'(comp_count) - qptr_t'(comp_pop_fire);
            end else begin
              ahead_q <= ahead_q - 1'b1;
            end
          end
        end
        TRACK_FIFO: begin
          if (comp_pop_fire) begin
            if (ahead_q == '0) begin
              track_q <= TRACK_DELIVERED;
            end else begin
              ahead_q <= ahead_q - 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

`ifdef HTD_QUEUE_THROUGH_FIFO
  // FIFO STATE
  // The FIFO entry that holds the tracked job is read by a hierarchical
  // reference, which makes the FIFO part provable by induction.
  slot_t fifo_write_ptr;
  slot_t fifo_read_ptr;
  completion_t fifo_tracked_entry;

  assign fifo_write_ptr = u_comp_fifo.write_ptr_q;
  assign fifo_read_ptr = u_comp_fifo.read_ptr_q;
  assign fifo_tracked_entry = u_comp_fifo.entry_q[slot_t'(fifo_read_ptr+ahead_q[SLOT_WIDTH-1:0])];
`endif

  // PROPERTIES
  always_comb begin
    if (rst_n && !init_q) begin
      assert (ring_used <= qptr_t'(QUEUE_DEPTH));
      assert (comp_count <= COUNT_WIDTH'(QUEUE_DEPTH));
      assert (!retire_fire || (ring_used != '0));
      assert (!push_fire || (ring_used != qptr_t'(QUEUE_DEPTH)));

      // The registered finish still finds its job live and not done
      if (loader_finish_valid) begin
        assert (slot_live[loader_finish.slot] && !ring_loader_slot_done[loader_finish.slot]);
      end

      // Kept in the ring at its place
      if (track_q == TRACK_RING) begin
        assert (ahead_q < ring_used);
        assert (slot_t'(head_slot + ahead_q[SLOT_WIDTH-1:0]) == tracked_slot_q);
        assert (ring_loader_slot_tag[tracked_slot_q] == tracked_tag_q);
      end

      // Retired in push order with its own tag
      if ((track_q == TRACK_RING) && retire_fire && (ahead_q == '0)) begin
        assert (head_slot == tracked_slot_q);
        assert (comp_push_data.tag == tracked_tag_q);
      end

`ifdef HTD_QUEUE_THROUGH_FIFO
      // Kept in the FIFO and popped in order
      if (track_q == TRACK_FIFO) begin
        assert (ahead_q < qptr_t'(comp_count));
        assert (fifo_tracked_entry.tag == tracked_tag_q);
      end
      if ((track_q == TRACK_FIFO) && comp_pop_fire && (ahead_q == '0)) begin
        assert (comp_pop_data.tag == tracked_tag_q);
      end
      assert (slot_t'(fifo_write_ptr - fifo_read_ptr) == comp_count[SLOT_WIDTH-1:0]);
`endif
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n && !init_q) begin
      cover ((track_q == TRACK_RING) && retire_fire && (ahead_q == qptr_t'(2)));
      cover ((track_q == TRACK_RING) && retire_fire && (ring_used == qptr_t'(6)));
      cover ((track_q == TRACK_FIFO) && comp_pop_fire && (ahead_q == qptr_t'(1)));
      cover (retire_fire && push_fire);
      cover (retire_fire && comp_pop_fire);
    end
  end

endmodule
