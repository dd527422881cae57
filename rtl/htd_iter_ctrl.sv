// Job hand-over, job setup, half-iteration sequencing, early stop and abort in decode.

module htd_iter_ctrl
  import htd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB RING
    input  slot_entry_t                   ring_ctrl_next,
    input  logic        [QUEUE_DEPTH-1:0] ring_slot_abort,
    output logic                          ctrl_ring_finish_valid,
    output finish_t                       ctrl_ring_finish,
    output logic                          ctrl_ring_decide_valid,
    output slot_t                         ctrl_ring_decide_slot,
    output logic                          ctrl_regs_half_done,

    // LOADER
    input  logic  loader_ctrl_job_valid,
    input  slot_t loader_ctrl_job_slot,
    input  side_t loader_ctrl_job_side,
    output logic  ctrl_loader_job_ready,
    output logic  ctrl_loader_release_valid,
    output side_t ctrl_loader_release_side,

    // BROADCAST
    output job_cfg_t  ctrl_job_cfg,
    output logic      ctrl_job_start,
    output job_cfg_t  ctrl_next_cfg,
    output logic      ctrl_next_setup,
    output half_cfg_t ctrl_half_cfg,
    output logic      ctrl_half_start,
    output logic      ctrl_dp_flush,

    // UNIT STATUS
    // verilator lint_off UNUSEDSIGNAL
    // Read only by the bound checker.
    input logic agu_ctrl_ready,
    // verilator lint_on UNUSEDSIGNAL
    input logic crc_ctrl_ready,
    input logic ext_ctrl_half_done,
    input logic ext_ctrl_last_write,
    input logic ext_ctrl_agree,
    input logic crc_ctrl_result_valid,
    input logic crc_ctrl_pass,

    // HARD-DECISION BUFFERS
    input  hd_state_e [NUM_HD_BUFS-1:0] ext_buf_state,
    output logic                        ctrl_ext_alloc_valid,
    output hd_buf_t                     ctrl_ext_alloc_buf,
    output job_rec_t                    ctrl_ext_alloc_rec,
    output logic                        ctrl_ext_close_valid,
    output hd_buf_t                     ctrl_ext_close_buf,
    output job_rec_t                    ctrl_ext_close_rec,
    output logic                        ctrl_crc_final_valid,
    output hd_buf_t                     ctrl_crc_final_buf,
    output logic                        ctrl_crc_final_second_pass
);

  typedef enum logic {
    STATE_IDLE,
    STATE_HALF_RUN
  } state_e;

  state_e state_q;

  // NEXT JOB, TAKEN FROM THE LOADER WHILE THE CURRENT ONE DECODES
  logic next_valid_q;
  slot_t next_slot_q;
  side_t next_side_q;
  slot_entry_t next_entry_q;
  job_cfg_t next_cfg;
  logic next_take;
  logic next_aborted;
  logic next_drop;

  // CURRENT JOB
  job_cfg_t job_cfg_q;
  hd_buf_t alloc_buf_q;
  half_count_t half_q;
  half_count_t half_last;
  logic half_interleaved;
  logic done_seen_q;
  logic agree_q;
  logic crc_seen_q;
  logic crc_pass_q;
  logic job_aborted;
  logic job_start_fire;
  logic half_start_fire;
  logic decide_fire;
  logic abort_fire;
  logic stop_crc;
  logic stop_agree;
  logic stop_limit;
  logic result_ready;
  logic done_now;
  logic agree_now;
  logic crc_seen_now;
  logic crc_pass_now;
  logic continue_fire;
  half_count_t half_next;
  half_count_t half_start_index;
  stop_reason_e stop_reason;
  job_rec_t rec_base;

  // NEXT JOB CONFIGURATION
  assign next_aborted = ring_slot_abort[next_slot_q];

  always_comb begin
    next_cfg = '0;
    next_cfg.slot = next_slot_q;
    next_cfg.desc = next_entry_q.desc;
    next_cfg.log2p = next_entry_q.geom.log2p;
    next_cfg.seg_len = next_entry_q.geom.seg_len;
    next_cfg.last_step = next_entry_q.geom.last_step;
    next_cfg.side = next_side_q;
    next_cfg.hd_buf = alloc_buf_q;
  end

  // HAND-OVER
  assign ctrl_loader_job_ready = !next_valid_q;
  assign next_take = loader_ctrl_job_valid && ctrl_loader_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_slot_q  <= '0;
      next_side_q  <= 1'b0;
    end else begin
      if (next_take) begin
        next_valid_q <= 1'b1;
        next_slot_q  <= loader_ctrl_job_slot;
        next_side_q  <= loader_ctrl_job_side;
      end else if (job_start_fire || next_drop) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  // The ring registers the entry of the loader's job slot every cycle, and
  // that slot holds its value in the cycle before a take, so the entry taken
  // here is the one of the slot taken.
  always_ff @(posedge clk) begin
    if (next_take) begin
      next_entry_q <= ring_ctrl_next;
    end
  end

  // An aborted next job is finished here and never started.
  assign next_drop = (state_q == STATE_IDLE) && next_valid_q && next_aborted;

  // JOB START
  // The CRC constants of the next job are prepared while the current job runs,
  // so the start waits only when the next job arrived late.
  assign job_start_fire = ((state_q == STATE_IDLE) || decide_fire) && next_valid_q && !next_aborted
                          && (ext_buf_state[alloc_buf_q] == HD_FREE) && crc_ctrl_ready
                          && !ctrl_next_setup;

  // HALF SEQUENCING
  assign half_interleaved = half_q[0];
  assign half_last = half_count_t'({job_cfg_q.desc.iter_m1, 1'b1});
  assign job_aborted = ring_slot_abort[job_cfg_q.slot];

  // HALF RESULT
  // Results are used in the cycle they arrive, so a continuing job issues its
  // next half without an extra decision cycle.
  assign done_now = done_seen_q || ext_ctrl_half_done;
  assign agree_now = ext_ctrl_half_done ? ext_ctrl_agree : agree_q;
  assign crc_seen_now = crc_seen_q || crc_ctrl_result_valid;
  assign crc_pass_now = crc_ctrl_result_valid ? crc_ctrl_pass : crc_pass_q;
  assign result_ready = (state_q == STATE_HALF_RUN) && done_now
                        && (crc_seen_now || half_interleaved);

  // DECISION
  assign stop_crc = job_cfg_q.desc.stop_crc_en && !half_interleaved && crc_pass_now;
  assign stop_agree = job_cfg_q.desc.stop_agree_en && (half_q != '0) && agree_now;
  assign stop_limit = (half_q == half_last);

  always_comb begin
    if (stop_crc) begin
      stop_reason = STOP_CRC;
    end else if (stop_agree) begin
      stop_reason = STOP_AGREE;
    end else begin
      stop_reason = STOP_LIMIT;
    end
  end

  // The abort flag is sampled before the decision, so an abort that is
  // already visible wins and a later one is excluded by the ring.
  assign abort_fire = job_aborted && (state_q != STATE_IDLE);
  assign decide_fire = result_ready && !job_aborted && (stop_crc || stop_agree || stop_limit);
  assign continue_fire = result_ready && !job_aborted && !(stop_crc || stop_agree || stop_limit);

  // A new job issues its first half in its start cycle, so a job switch costs
  // no more than a half switch. The AGU setup of the job is over long before
  // half 0 ends, so an interleaved half never waits for it.
  assign half_next = half_q + 1'b1;
  assign half_start_fire = job_start_fire || continue_fire;
  assign half_start_index = job_start_fire ? '0 : half_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      half_q <= '0;
      done_seen_q <= 1'b0;
      agree_q <= 1'b0;
      crc_seen_q <= 1'b0;
      crc_pass_q <= 1'b0;
      alloc_buf_q <= 1'b0;
    end else begin
      unique case (state_q)
        STATE_IDLE: begin
          if (job_start_fire) begin
            state_q <= STATE_HALF_RUN;
            alloc_buf_q <= !alloc_buf_q;
            half_q <= '0;
            done_seen_q <= 1'b0;
            crc_seen_q <= 1'b0;
          end
        end

        STATE_HALF_RUN: begin
          if (decide_fire && job_start_fire) begin
            alloc_buf_q <= !alloc_buf_q;
            half_q <= '0;
            done_seen_q <= 1'b0;
            crc_seen_q <= 1'b0;
          end else if (abort_fire || decide_fire) begin
            state_q <= STATE_IDLE;
          end else if (continue_fire) begin
            half_q <= half_next;
            done_seen_q <= 1'b0;
            crc_seen_q <= 1'b0;
          end else begin
            if (ext_ctrl_half_done) begin
              done_seen_q <= 1'b1;
              agree_q <= ext_ctrl_agree;
            end
            if (crc_ctrl_result_valid) begin
              crc_seen_q <= 1'b1;
              crc_pass_q <= crc_ctrl_pass;
            end
          end
        end

        default: begin
          state_q <= STATE_IDLE;
        end
      endcase
    end
  end

  // JOB CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cfg_q <= '0;
    end else if (job_start_fire) begin
      job_cfg_q <= next_cfg;
    end
  end

  // HALF CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_half_cfg <= '0;
    end else if (half_start_fire) begin
      ctrl_half_cfg.half <= half_start_index;
      ctrl_half_cfg.interleaved <= half_start_index[0];
      ctrl_half_cfg.first_half <= (half_start_index == '0);
      ctrl_half_cfg.first_of_code <= (half_start_index[HALF_WIDTH-1:1] == '0);
      ctrl_half_cfg.nii_sel <= half_start_index[1];
    end
  end

  // A half whose last write-back lands in the abort cycle has completed, because
  // the flush that follows stops only later writes.
  logic half_written;

  assign half_written = done_now || ext_ctrl_last_write;

  // STROBES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_job_start <= 1'b0;
      ctrl_next_setup <= 1'b0;
      ctrl_half_start <= 1'b0;
      ctrl_dp_flush <= 1'b0;
      ctrl_regs_half_done <= 1'b0;
    end else begin
      ctrl_job_start <= job_start_fire;
      ctrl_next_setup <= next_take;
      ctrl_half_start <= half_start_fire;
      ctrl_dp_flush <= abort_fire;
      ctrl_regs_half_done <= (result_ready && !job_aborted) || (abort_fire && half_written);
    end
  end

  assign ctrl_job_cfg = job_cfg_q;
  assign ctrl_next_cfg = next_cfg;

  // The ring sees the decision in its own cycle, so an abort written in that
  // cycle already skips the decided job.
  assign ctrl_ring_decide_valid = decide_fire;
  assign ctrl_ring_decide_slot = job_cfg_q.slot;

  // BUFFER RECORD
  always_comb begin
    rec_base = '0;
    rec_base.slot = job_cfg_q.slot;
    rec_base.tag = job_cfg_q.desc.tag;
    rec_base.k = job_cfg_q.desc.k;
    rec_base.log2p = job_cfg_q.log2p;
    rec_base.seg_len = job_cfg_q.seg_len;
    rec_base.crc_poly = job_cfg_q.desc.crc_poly;
  end

  // BUFFER ALLOCATION AND CLOSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_ext_alloc_valid <= 1'b0;
      ctrl_ext_alloc_buf <= 1'b0;
      ctrl_ext_alloc_rec <= '0;
      ctrl_ext_close_valid <= 1'b0;
      ctrl_ext_close_buf <= 1'b0;
      ctrl_ext_close_rec <= '0;
      ctrl_crc_final_valid <= 1'b0;
      ctrl_crc_final_buf <= 1'b0;
      ctrl_crc_final_second_pass <= 1'b0;
    end else begin
      ctrl_ext_alloc_valid <= job_start_fire;
      ctrl_ext_close_valid <= decide_fire || abort_fire;
      ctrl_crc_final_valid <= decide_fire;
      if (job_start_fire) begin
        ctrl_ext_alloc_buf <= alloc_buf_q;
        ctrl_ext_alloc_rec <= '0;
        ctrl_ext_alloc_rec.slot <= next_cfg.slot;
        ctrl_ext_alloc_rec.tag <= next_cfg.desc.tag;
        ctrl_ext_alloc_rec.k <= next_cfg.desc.k;
        ctrl_ext_alloc_rec.log2p <= next_cfg.log2p;
        ctrl_ext_alloc_rec.seg_len <= next_cfg.seg_len;
        ctrl_ext_alloc_rec.crc_poly <= next_cfg.desc.crc_poly;
      end
      if (decide_fire || abort_fire) begin
        ctrl_ext_close_buf <= job_cfg_q.hd_buf;
        ctrl_ext_close_rec <= rec_base;
        ctrl_ext_close_rec.last_interleaved <= half_interleaved;
        ctrl_ext_close_rec.aborted <= abort_fire;
        ctrl_ext_close_rec.stop <= abort_fire ? STOP_NONE : stop_reason;
        ctrl_ext_close_rec.halves <= (decide_fire || ((state_q == STATE_HALF_RUN) && half_written))
                                     ? half_q + 1'b1 : half_q;
      end
      if (decide_fire) begin
        ctrl_crc_final_buf <= job_cfg_q.hd_buf;
        ctrl_crc_final_second_pass <= half_interleaved;
      end
    end
  end

  // SIDE RELEASE AND DIRECT FINISH OF ABORTED LOADED JOBS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_loader_release_valid <= 1'b0;
      ctrl_loader_release_side <= 1'b0;
      ctrl_ring_finish_valid <= 1'b0;
      ctrl_ring_finish <= '0;
    end else begin
      ctrl_loader_release_valid <= decide_fire || abort_fire || next_drop;
      if (decide_fire || abort_fire) begin
        ctrl_loader_release_side <= job_cfg_q.side;
      end else begin
        ctrl_loader_release_side <= next_side_q;
      end
      ctrl_ring_finish_valid <= next_drop;
      ctrl_ring_finish.slot <= next_slot_q;
      ctrl_ring_finish.status <= STATUS_ABORTED;
      ctrl_ring_finish.halves <= '0;
      ctrl_ring_finish.crc_pass <= 1'b0;
      ctrl_ring_finish.stop <= STOP_NONE;
    end
  end

endmodule
