// Unit testbench top of the LLR loader, its reset synchronizer and a model of the ring's read ports.

module htd_llr_loader_tb
  import htd_pkg::*;
#(
    localparam int unsigned NUM_TAGS = 2 ** TAG_WIDTH
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync,

    // BUILD CONSTANTS
    output logic [7:0] cfg_num_siso,
    output logic [7:0] cfg_llr_width,

    // AXI4-STREAM INPUT
    input  logic                     llr_tvalid,
    output logic                     llr_tready,
    input  logic [IN_DATA_WIDTH-1:0] llr_tdata,
    input  logic [IN_USER_WIDTH-1:0] llr_tuser,
    input  logic                     llr_tlast,

    // JOB RING
    input  tag_t                          slot_tag       [QUEUE_DEPTH],
    input  log2p_t                        slot_log2p     [QUEUE_DEPTH],
    input  blk_len_t                      slot_seg_len   [QUEUE_DEPTH],
    input  logic                          push_valid,
    input  slot_t                         push_slot,
    input  tag_t                          push_tag,
    input  log2p_t                        push_log2p,
    input  blk_len_t                      push_seg_len,
    input  logic        [QUEUE_DEPTH-1:0] slot_done,
    input  logic        [QUEUE_DEPTH-1:0] slot_abort,
    input  logic        [   NUM_TAGS-1:0] tag_reserved,
    input  qptr_t                         q_tail,
    input  logic        [           31:0] noise,
    output logic                          finish_valid,
    output slot_t                         finish_slot,
    output logic        [            1:0] finish_status,
    output half_count_t                   finish_halves,
    output logic                          finish_crc_pass,
    output logic        [            1:0] finish_stop,
    output logic                          finish_queued,
    output logic                          reserve_valid,
    output tag_t                          reserve_tag,
    output logic                          free_valid,
    output tag_t                          free_tag,
    output logic                          free_all,
    output logic                          unknown_packet,

    // HAND-OVER
    output logic  job_valid,
    output slot_t job_slot,
    output side_t job_side,
    input  logic  job_ready,
    input  logic  release_valid,
    input  side_t release_side,

    // CHANNEL READ
    input  side_t cfg_side,
    input  logic  half_first,
    input  logic  half_interleaved,
    input  logic  dp_flush,
    input  logic  issue_valid,
    input  step_t issue_step,
    output llr_t  chan_sys_even   [ NUM_SISO],
    output llr_t  chan_sys_odd    [ NUM_SISO],
    output llr_t  chan_par_even   [ NUM_SISO],
    output llr_t  chan_par_odd    [ NUM_SISO],
    output llr_t  tail            [TAIL_LLRS]
);

  tag_t [QUEUE_DEPTH-1:0] ring_loader_slot_tag;
  load_event_t loader_ring_event;
  job_cfg_t ctrl_job_cfg;
  half_cfg_t ctrl_half_cfg;
  agu_issue_t agu_issue;
  chan_pair_t [NUM_SISO-1:0] loader_siso_chan;
  llr_t [TAIL_LLRS-1:0] loader_siso_tail;

  assign cfg_num_siso  = 8'(NUM_SISO);
  assign cfg_llr_width = 8'(LLR_WIDTH);

  // Fields the loader does not use carry noise.
  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      ring_loader_slot_tag[i] = slot_tag[i];
    end
    ctrl_job_cfg = job_cfg_t'({$bits(job_cfg_t) / 32 + 1{noise}});
    ctrl_job_cfg.side = cfg_side;
    ctrl_half_cfg = half_cfg_t'(noise);
    ctrl_half_cfg.first_half = half_first;
    ctrl_half_cfg.interleaved = half_interleaved;
    agu_issue = agu_issue_t'({$bits(agu_issue_t) / 32 + 1{noise}});
    agu_issue.valid = issue_valid;
    agu_issue.step = issue_step;
  end

  // RING READ PORTS
  // Both entries are registered every cycle, and a push into the slot read
  // in that cycle passes to the register.
  load_entry_t [QUEUE_DEPTH-1:0] ring_entry;
  load_entry_t push_entry;
  slot_t loader_ring_read_slot;
  slot_t read_next_slot;
  load_entry_t ring_loader_cur;
  load_entry_t ring_loader_next;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      ring_entry[i].tag = slot_tag[i];
      ring_entry[i].log2p = slot_log2p[i];
      ring_entry[i].seg_len = slot_seg_len[i];
    end
    push_entry.tag = push_tag;
    push_entry.log2p = push_log2p;
    push_entry.seg_len = push_seg_len;
  end

  assign read_next_slot = loader_ring_read_slot + 1'b1;

  always_ff @(posedge clk) begin
    if (push_valid && (push_slot == loader_ring_read_slot)) begin
      ring_loader_cur <= push_entry;
    end else begin
      ring_loader_cur <= ring_entry[loader_ring_read_slot];
    end
    if (push_valid && (push_slot == read_next_slot)) begin
      ring_loader_next <= push_entry;
    end else begin
      ring_loader_next <= ring_entry[read_next_slot];
    end
  end

  // RESET
  logic in_service;

  htd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync),
      .in_service(in_service)
  );

  htd_llr_loader u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .reset_loader_in_service  (in_service),
      .llr_tvalid               (llr_tvalid),
      .llr_tready               (llr_tready),
      .llr_tdata                (llr_tdata),
      .llr_tuser                (llr_tuser),
      .llr_tlast                (llr_tlast),
      .ring_loader_slot_tag     (ring_loader_slot_tag),
      .ring_loader_slot_done    (slot_done),
      .ring_slot_abort          (slot_abort),
      .ring_loader_reserved     (tag_reserved),
      .ring_loader_tail         (q_tail),
      .loader_ring_read_slot    (loader_ring_read_slot),
      .ring_loader_cur          (ring_loader_cur),
      .ring_loader_next         (ring_loader_next),
      .loader_ring_event        (loader_ring_event),
      .loader_ctrl_job_valid    (job_valid),
      .loader_ctrl_job_slot     (job_slot),
      .loader_ctrl_job_side     (job_side),
      .ctrl_loader_job_ready    (job_ready),
      .ctrl_loader_release_valid(release_valid),
      .ctrl_loader_release_side (release_side),
      .ctrl_job_cfg             (ctrl_job_cfg),
      .ctrl_half_cfg            (ctrl_half_cfg),
      .ctrl_dp_flush            (dp_flush),
      .agu_issue                (agu_issue),
      .loader_siso_chan         (loader_siso_chan),
      .loader_siso_tail         (loader_siso_tail)
  );

  assign finish_valid = loader_ring_event.finish_valid;
  assign finish_slot = loader_ring_event.finish.slot;
  assign finish_status = loader_ring_event.finish.status;
  assign finish_halves = loader_ring_event.finish.halves;
  assign finish_crc_pass = loader_ring_event.finish.crc_pass;
  assign finish_stop = loader_ring_event.finish.stop;
  assign finish_queued = loader_ring_event.finish_queued;
  assign reserve_valid = loader_ring_event.reserve_valid;
  assign reserve_tag = loader_ring_event.reserve_tag;
  assign free_valid = loader_ring_event.free_valid;
  assign free_tag = loader_ring_event.free_tag;
  assign free_all = loader_ring_event.free_all;
  assign unknown_packet = loader_ring_event.unknown_packet;

  always_comb begin
    for (int unsigned p = 0; p < NUM_SISO; p++) begin
      chan_sys_even[p] = loader_siso_chan[p].sys_even;
      chan_sys_odd[p]  = loader_siso_chan[p].sys_odd;
      chan_par_even[p] = loader_siso_chan[p].par_even;
      chan_par_odd[p]  = loader_siso_chan[p].par_odd;
    end
    for (int unsigned i = 0; i < TAIL_LLRS; i++) begin
      tail[i] = loader_siso_tail[i];
    end
  end

endmodule
