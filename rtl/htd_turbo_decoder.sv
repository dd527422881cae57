// Top level of the turbo decoder engine.

module htd_turbo_decoder
  import htd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 SLAVE
    input  logic                        apb_psel,
    input  logic                        apb_penable,
    input  logic                        apb_pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] apb_paddr,
    input  logic [  APB_DATA_WIDTH-1:0] apb_pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] apb_pstrb,
    input  logic [                 2:0] apb_pprot,
    output logic                        apb_pready,
    output logic [  APB_DATA_WIDTH-1:0] apb_prdata,
    output logic                        apb_pslverr,

    // LLR INPUT STREAM
    input  logic                     llr_tvalid,
    output logic                     llr_tready,
    input  logic [IN_DATA_WIDTH-1:0] llr_tdata,
    input  logic [IN_USER_WIDTH-1:0] llr_tuser,
    input  logic                     llr_tlast,

    // HARD-DECISION OUTPUT STREAM
    output logic                      hard_tvalid,
    input  logic                      hard_tready,
    output logic [OUT_DATA_WIDTH-1:0] hard_tdata,
    output logic [OUT_USER_WIDTH-1:0] hard_tuser,
    output logic                      hard_tlast,

    output logic irq
);

  // RESET
  localparam int unsigned PORT_APB = 0;
  localparam int unsigned PORT_LLR = 1;
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned NUM_TAGS = 2 ** TAG_WIDTH;

  logic rst_n_sync;
  logic [NUM_PORTS-1:0] reset_in_service;

  // JOB RING
  tag_t [QUEUE_DEPTH-1:0] ring_loader_slot_tag;
  logic [QUEUE_DEPTH-1:0] ring_loader_slot_done;
  logic [QUEUE_DEPTH-1:0] ring_slot_abort;
  logic [NUM_TAGS-1:0] ring_loader_reserved;
  qptr_t ring_loader_tail;
  slot_t loader_ring_read_slot;
  load_entry_t ring_loader_cur;
  load_entry_t ring_loader_next;
  slot_entry_t ring_ctrl_next;
  load_event_t loader_ring_event;
  logic ctrl_ring_finish_valid;
  finish_t ctrl_ring_finish;
  logic output_ring_finish_valid;
  finish_t output_ring_finish;
  logic ctrl_ring_decide_valid;
  slot_t ctrl_ring_decide_slot;
  logic ctrl_regs_half_done;

  // LOADER HAND-OVER
  logic loader_ctrl_job_valid;
  slot_t loader_ctrl_job_slot;
  side_t loader_ctrl_job_side;
  logic ctrl_loader_job_ready;
  logic ctrl_loader_release_valid;
  side_t ctrl_loader_release_side;

  // BROADCAST
  job_cfg_t ctrl_job_cfg;
  logic ctrl_job_start;
  job_cfg_t ctrl_next_cfg;
  logic ctrl_next_setup;
  half_cfg_t ctrl_half_cfg;
  logic ctrl_half_start;
  logic ctrl_dp_flush;
  logic agu_ctrl_ready;
  logic crc_ctrl_ready;

  // DATAPATH
  agu_issue_t agu_issue;
  ext_row_t ext_perm_rd_even;
  ext_row_t ext_perm_rd_odd;
  lane_read_t perm_siso_rd;
  chan_pair_t [NUM_SISO-1:0] loader_siso_chan;
  llr_t [TAIL_LLRS-1:0] loader_siso_tail;
  siso_out_t siso_out;
  logic siso_busy;
  ext_write_t perm_ext_wr;
  logic ext_ctrl_half_done;
  logic ext_ctrl_last_write;
  logic ext_ctrl_agree;
  logic crc_ctrl_result_valid;
  logic crc_ctrl_pass;

  // HARD-DECISION BUFFERS
  hd_state_e [NUM_HD_BUFS-1:0] ext_buf_state;
  job_rec_t [NUM_HD_BUFS-1:0] ext_buf_rec;
  logic ctrl_ext_alloc_valid;
  hd_buf_t ctrl_ext_alloc_buf;
  job_rec_t ctrl_ext_alloc_rec;
  logic ctrl_ext_close_valid;
  hd_buf_t ctrl_ext_close_buf;
  job_rec_t ctrl_ext_close_rec;
  logic ctrl_crc_final_valid;
  hd_buf_t ctrl_crc_final_buf;
  logic ctrl_crc_final_second_pass;
  logic output_ext_release_valid;
  hd_buf_t output_ext_release_buf;
  logic crc_ext_hd_rd_valid;
  hd_buf_t crc_ext_hd_rd_buf;
  hd_addr_t crc_ext_hd_rd_addr;
  logic output_ext_hd_rd_valid;
  hd_buf_t output_ext_hd_rd_buf;
  hd_addr_t output_ext_hd_rd_addr;
  logic ext_output_hd_gnt;
  logic [HD_WORD_WIDTH-1:0] ext_hd_rd_even;
  logic [HD_WORD_WIDTH-1:0] ext_hd_rd_odd;
  logic [NUM_HD_BUFS-1:0] crc_out_valid;
  logic [NUM_HD_BUFS-1:0] crc_out_pass;

  // RESET
  htd_reset_sync #(
      .NUM_PORTS(NUM_PORTS)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync),
      .in_service(reset_in_service)
  );

  // REGISTERS AND JOB RING
  htd_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .reset_regs_in_service   (reset_in_service[PORT_APB]),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_pready              (apb_pready),
      .apb_prdata              (apb_prdata),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .ring_loader_slot_tag    (ring_loader_slot_tag),
      .ring_loader_slot_done   (ring_loader_slot_done),
      .ring_slot_abort         (ring_slot_abort),
      .ring_loader_reserved    (ring_loader_reserved),
      .ring_loader_tail        (ring_loader_tail),
      .loader_ring_read_slot   (loader_ring_read_slot),
      .ring_loader_cur         (ring_loader_cur),
      .ring_loader_next        (ring_loader_next),
      .loader_ring_job_slot    (loader_ctrl_job_slot),
      .ring_ctrl_next          (ring_ctrl_next),
      .loader_ring_event       (loader_ring_event),
      .ctrl_ring_finish_valid  (ctrl_ring_finish_valid),
      .ctrl_ring_finish        (ctrl_ring_finish),
      .output_ring_finish_valid(output_ring_finish_valid),
      .output_ring_finish      (output_ring_finish),
      .ctrl_ring_decide_valid  (ctrl_ring_decide_valid),
      .ctrl_ring_decide_slot   (ctrl_ring_decide_slot),
      .siso_regs_busy          (siso_busy),
      .ctrl_regs_half_done     (ctrl_regs_half_done)
  );

  // LLR LOADER
  htd_llr_loader u_llr_loader (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .reset_loader_in_service  (reset_in_service[PORT_LLR]),
      .llr_tvalid               (llr_tvalid),
      .llr_tready               (llr_tready),
      .llr_tdata                (llr_tdata),
      .llr_tuser                (llr_tuser),
      .llr_tlast                (llr_tlast),
      .ring_loader_slot_tag     (ring_loader_slot_tag),
      .ring_loader_slot_done    (ring_loader_slot_done),
      .ring_slot_abort          (ring_slot_abort),
      .ring_loader_reserved     (ring_loader_reserved),
      .ring_loader_tail         (ring_loader_tail),
      .loader_ring_read_slot    (loader_ring_read_slot),
      .ring_loader_cur          (ring_loader_cur),
      .ring_loader_next         (ring_loader_next),
      .loader_ring_event        (loader_ring_event),
      .loader_ctrl_job_valid    (loader_ctrl_job_valid),
      .loader_ctrl_job_slot     (loader_ctrl_job_slot),
      .loader_ctrl_job_side     (loader_ctrl_job_side),
      .ctrl_loader_job_ready    (ctrl_loader_job_ready),
      .ctrl_loader_release_valid(ctrl_loader_release_valid),
      .ctrl_loader_release_side (ctrl_loader_release_side),
      .ctrl_job_cfg             (ctrl_job_cfg),
      .ctrl_half_cfg            (ctrl_half_cfg),
      .ctrl_dp_flush            (ctrl_dp_flush),
      .agu_issue                (agu_issue),
      .loader_siso_chan         (loader_siso_chan),
      .loader_siso_tail         (loader_siso_tail)
  );

  // ITERATION CONTROLLER
  htd_iter_ctrl u_iter_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .ring_ctrl_next            (ring_ctrl_next),
      .ring_slot_abort           (ring_slot_abort),
      .ctrl_ring_finish_valid    (ctrl_ring_finish_valid),
      .ctrl_ring_finish          (ctrl_ring_finish),
      .ctrl_ring_decide_valid    (ctrl_ring_decide_valid),
      .ctrl_ring_decide_slot     (ctrl_ring_decide_slot),
      .ctrl_regs_half_done       (ctrl_regs_half_done),
      .loader_ctrl_job_valid     (loader_ctrl_job_valid),
      .loader_ctrl_job_slot      (loader_ctrl_job_slot),
      .loader_ctrl_job_side      (loader_ctrl_job_side),
      .ctrl_loader_job_ready     (ctrl_loader_job_ready),
      .ctrl_loader_release_valid (ctrl_loader_release_valid),
      .ctrl_loader_release_side  (ctrl_loader_release_side),
      .ctrl_job_cfg              (ctrl_job_cfg),
      .ctrl_job_start            (ctrl_job_start),
      .ctrl_next_cfg             (ctrl_next_cfg),
      .ctrl_next_setup           (ctrl_next_setup),
      .ctrl_half_cfg             (ctrl_half_cfg),
      .ctrl_half_start           (ctrl_half_start),
      .ctrl_dp_flush             (ctrl_dp_flush),
      .agu_ctrl_ready            (agu_ctrl_ready),
      .crc_ctrl_ready            (crc_ctrl_ready),
      .ext_ctrl_half_done        (ext_ctrl_half_done),
      .ext_ctrl_last_write       (ext_ctrl_last_write),
      .ext_ctrl_agree            (ext_ctrl_agree),
      .crc_ctrl_result_valid     (crc_ctrl_result_valid),
      .crc_ctrl_pass             (crc_ctrl_pass),
      .ext_buf_state             (ext_buf_state),
      .ctrl_ext_alloc_valid      (ctrl_ext_alloc_valid),
      .ctrl_ext_alloc_buf        (ctrl_ext_alloc_buf),
      .ctrl_ext_alloc_rec        (ctrl_ext_alloc_rec),
      .ctrl_ext_close_valid      (ctrl_ext_close_valid),
      .ctrl_ext_close_buf        (ctrl_ext_close_buf),
      .ctrl_ext_close_rec        (ctrl_ext_close_rec),
      .ctrl_crc_final_valid      (ctrl_crc_final_valid),
      .ctrl_crc_final_buf        (ctrl_crc_final_buf),
      .ctrl_crc_final_second_pass(ctrl_crc_final_second_pass)
  );

  // QPP ADDRESS GENERATOR
  htd_qpp_agu u_qpp_agu (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .ctrl_job_cfg   (ctrl_job_cfg),
      .ctrl_job_start (ctrl_job_start),
      .ctrl_half_cfg  (ctrl_half_cfg),
      .ctrl_half_start(ctrl_half_start),
      .ctrl_dp_flush  (ctrl_dp_flush),
      .agu_ctrl_ready (agu_ctrl_ready),
      .agu_issue      (agu_issue)
  );

  // PERMUTATION NETWORK
  htd_perm_net u_perm_net (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .ctrl_dp_flush   (ctrl_dp_flush),
      .agu_issue       (agu_issue),
      .ext_perm_rd_even(ext_perm_rd_even),
      .ext_perm_rd_odd (ext_perm_rd_odd),
      .perm_siso_rd    (perm_siso_rd),
      .siso_out        (siso_out),
      .perm_ext_wr     (perm_ext_wr)
  );

  // SISO ARRAY
  htd_siso_array u_siso_array (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .ctrl_job_cfg    (ctrl_job_cfg),
      .ctrl_job_start  (ctrl_job_start),
      .ctrl_half_cfg   (ctrl_half_cfg),
      .ctrl_half_start (ctrl_half_start),
      .ctrl_dp_flush   (ctrl_dp_flush),
      .perm_siso_rd    (perm_siso_rd),
      .loader_siso_chan(loader_siso_chan),
      .loader_siso_tail(loader_siso_tail),
      .siso_out        (siso_out),
      .siso_busy       (siso_busy)
  );

  // EXTRINSIC MEMORY
  htd_ext_mem u_ext_mem (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .ctrl_job_cfg            (ctrl_job_cfg),
      .ctrl_half_cfg           (ctrl_half_cfg),
      .ctrl_half_start         (ctrl_half_start),
      .ctrl_dp_flush           (ctrl_dp_flush),
      .agu_issue               (agu_issue),
      .ext_perm_rd_even        (ext_perm_rd_even),
      .ext_perm_rd_odd         (ext_perm_rd_odd),
      .perm_ext_wr             (perm_ext_wr),
      .siso_out                (siso_out),
      .ext_ctrl_half_done      (ext_ctrl_half_done),
      .ext_ctrl_last_write     (ext_ctrl_last_write),
      .ext_ctrl_agree          (ext_ctrl_agree),
      .ctrl_ext_alloc_valid    (ctrl_ext_alloc_valid),
      .ctrl_ext_alloc_buf      (ctrl_ext_alloc_buf),
      .ctrl_ext_alloc_rec      (ctrl_ext_alloc_rec),
      .ctrl_ext_close_valid    (ctrl_ext_close_valid),
      .ctrl_ext_close_buf      (ctrl_ext_close_buf),
      .ctrl_ext_close_rec      (ctrl_ext_close_rec),
      .output_ext_release_valid(output_ext_release_valid),
      .output_ext_release_buf  (output_ext_release_buf),
      .ext_buf_state           (ext_buf_state),
      .ext_buf_rec             (ext_buf_rec),
      .crc_ext_hd_rd_valid     (crc_ext_hd_rd_valid),
      .crc_ext_hd_rd_buf       (crc_ext_hd_rd_buf),
      .crc_ext_hd_rd_addr      (crc_ext_hd_rd_addr),
      .output_ext_hd_rd_valid  (output_ext_hd_rd_valid),
      .output_ext_hd_rd_buf    (output_ext_hd_rd_buf),
      .output_ext_hd_rd_addr   (output_ext_hd_rd_addr),
      .ext_output_hd_gnt       (ext_output_hd_gnt),
      .ext_hd_rd_even          (ext_hd_rd_even),
      .ext_hd_rd_odd           (ext_hd_rd_odd)
  );

  // CRC UNIT
  htd_crc u_crc (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .ctrl_job_cfg              (ctrl_job_cfg),
      .ctrl_job_start            (ctrl_job_start),
      .ctrl_next_cfg             (ctrl_next_cfg),
      .ctrl_next_setup           (ctrl_next_setup),
      .ctrl_half_cfg             (ctrl_half_cfg),
      .ctrl_half_start           (ctrl_half_start),
      .ctrl_dp_flush             (ctrl_dp_flush),
      .crc_ctrl_ready            (crc_ctrl_ready),
      .siso_out                  (siso_out),
      .crc_ctrl_result_valid     (crc_ctrl_result_valid),
      .crc_ctrl_pass             (crc_ctrl_pass),
      .ctrl_crc_final_valid      (ctrl_crc_final_valid),
      .ctrl_crc_final_buf        (ctrl_crc_final_buf),
      .ctrl_crc_final_second_pass(ctrl_crc_final_second_pass),
      .ext_buf_rec               (ext_buf_rec),
      .crc_ext_hd_rd_valid       (crc_ext_hd_rd_valid),
      .crc_ext_hd_rd_buf         (crc_ext_hd_rd_buf),
      .crc_ext_hd_rd_addr        (crc_ext_hd_rd_addr),
      .ext_hd_rd_even            (ext_hd_rd_even),
      .ext_hd_rd_odd             (ext_hd_rd_odd),
      .crc_out_valid             (crc_out_valid),
      .crc_out_pass              (crc_out_pass),
      .output_ext_release_valid  (output_ext_release_valid),
      .output_ext_release_buf    (output_ext_release_buf)
  );

  // OUTPUT UNIT
  htd_output u_output (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .hard_tvalid             (hard_tvalid),
      .hard_tready             (hard_tready),
      .hard_tdata              (hard_tdata),
      .hard_tuser              (hard_tuser),
      .hard_tlast              (hard_tlast),
      .ext_buf_state           (ext_buf_state),
      .ext_buf_rec             (ext_buf_rec),
      .output_ext_hd_rd_valid  (output_ext_hd_rd_valid),
      .output_ext_hd_rd_buf    (output_ext_hd_rd_buf),
      .output_ext_hd_rd_addr   (output_ext_hd_rd_addr),
      .ext_output_hd_gnt       (ext_output_hd_gnt),
      .ext_hd_rd_even          (ext_hd_rd_even),
      .ext_hd_rd_odd           (ext_hd_rd_odd),
      .crc_out_valid           (crc_out_valid),
      .crc_out_pass            (crc_out_pass),
      .output_ext_release_valid(output_ext_release_valid),
      .output_ext_release_buf  (output_ext_release_buf),
      .output_ring_finish_valid(output_ring_finish_valid),
      .output_ring_finish      (output_ring_finish)
  );

endmodule
