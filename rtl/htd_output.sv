// AXI4-Stream hard-decision output and completion of decoded jobs.

module htd_output
  import htd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-STREAM OUTPUT
    output logic                      hard_tvalid,
    input  logic                      hard_tready,
    output logic [OUT_DATA_WIDTH-1:0] hard_tdata,
    output logic [OUT_USER_WIDTH-1:0] hard_tuser,
    output logic                      hard_tlast,

    // HARD-DECISION BUFFERS
    input  hd_state_e [  NUM_HD_BUFS-1:0] ext_buf_state,
    input  job_rec_t  [  NUM_HD_BUFS-1:0] ext_buf_rec,
    output logic                          output_ext_hd_rd_valid,
    output hd_buf_t                       output_ext_hd_rd_buf,
    output hd_addr_t                      output_ext_hd_rd_addr,
    input  logic                          ext_output_hd_gnt,
    input  logic      [HD_WORD_WIDTH-1:0] ext_hd_rd_even,
    input  logic      [HD_WORD_WIDTH-1:0] ext_hd_rd_odd,
    input  logic      [  NUM_HD_BUFS-1:0] crc_out_valid,
    input  logic      [  NUM_HD_BUFS-1:0] crc_out_pass,
    output logic                          output_ext_release_valid,
    output hd_buf_t                       output_ext_release_buf,

    // COMPLETION
    output logic    output_ring_finish_valid,
    output finish_t output_ring_finish
);

  // A chunk is one lane's even and odd word at one address, interleaved into 64 positions.
  localparam int unsigned CHUNK_PAIRS = HD_ROWS_PER_WORD;
  localparam int unsigned CHUNK_WIDTH = 2 * CHUNK_PAIRS;
  localparam int unsigned SHIFT_WIDTH = $clog2(CHUNK_PAIRS);  // pair offset in a beat
  localparam int unsigned PAIRS_WIDTH = SHIFT_WIDTH + 1;  // 1 to 32 pairs in a chunk
  localparam int unsigned FIFO_DEPTH = 4;  // covers grant to pop, three cycles
  localparam int unsigned CREDIT_WIDTH = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ENTRY_WIDTH = CHUNK_WIDTH + SHIFT_WIDTH + 3;

  if (CHUNK_WIDTH != OUT_DATA_WIDTH) begin : g_width_check
    $error("a hard-decision word lane must fill exactly one output beat");
  end

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_STREAM,
    OUT_WAIT_CRC,
    OUT_FINISH
  } out_state_e;

  // JOB CONTROL
  out_state_e state_q;
  hd_buf_t buf_ptr_q;
  // verilator lint_off UNUSEDSIGNAL
  job_rec_t start_rec;  // K and the CRC fields belong to the CRC unit
  // verilator lint_on UNUSEDSIGNAL
  logic job_ready;
  logic job_start;
  logic abort_start;
  logic last_beat_done;
  logic crc_done;
  slot_t job_slot_q;
  tag_t job_tag_q;
  half_count_t job_halves_q;
  stop_reason_e job_stop_q;
  job_status_e job_status_q;
  logic job_crc_pass_q;
  blk_len_t job_seg_len_q;
  lane_t job_last_lane_q;

  // READ REQUESTS
  lane_t req_lane_q;
  hd_addr_t req_addr_q;
  blk_len_t req_remain_q;  // bits of the lane from this chunk on
  logic [SHIFT_WIDTH-1:0] req_shift_q;  // pairs already in the beat the chunk starts in
  logic req_lane_last_q;
  logic req_done_q;
  logic [CREDIT_WIDTH-1:0] outstanding_q;  // granted and not yet popped
  logic req_chunk_last_q;  // chunk ends the lane
  logic [PAIRS_WIDTH-1:0] req_pairs_q;  // pairs of the lane in this chunk
  blk_len_t req_remain_next;
  logic req_remain_short;
  logic req_job_last;
  logic [PAIRS_WIDTH-1:0] req_total;
  logic req_emit;
  logic req_tail;
  logic req_grant;

  // READ DATA AND CHUNK STAGES
  logic read_valid_q;
  lane_t read_lane_q;
  logic [PAIRS_WIDTH-1:0] read_pairs_q;
  logic [SHIFT_WIDTH-1:0] read_shift_q;
  logic [SHIFT_WIDTH-1:0] read_shift_next_q;
  logic read_emit_q;
  logic read_job_last_q;
  logic read_tail_q;
  logic [NUM_SISO-1:0][CHUNK_WIDTH-1:0] lane_chunk;
  logic [CHUNK_WIDTH-1:0] read_mask;
  logic chunk_valid_q;
  logic [CHUNK_WIDTH-1:0] chunk_data_q;
  logic [SHIFT_WIDTH-1:0] chunk_shift_q;
  logic [SHIFT_WIDTH-1:0] chunk_shift_next_q;
  logic chunk_emit_q;
  logic chunk_job_last_q;
  logic chunk_tail_q;
  logic [SHIFT_WIDTH+1:0] chunk_shift_bits;
  logic [CHUNK_WIDTH-1:0] chunk_rotated;

  // CHUNK FIFO
  logic [ENTRY_WIDTH-1:0] fifo_push_data;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only, credits keep the FIFO from overflowing.
  logic fifo_push_ready;
  logic [CREDIT_WIDTH-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL
  logic fifo_pop_valid;
  logic fifo_pop;
  logic [ENTRY_WIDTH-1:0] fifo_pop_data;
  logic [CHUNK_WIDTH-1:0] head_rotated;
  logic [SHIFT_WIDTH-1:0] head_shift_next;
  logic head_emit;
  logic head_job_last;
  logic head_tail;

  // GEARBOX
  logic [CHUNK_WIDTH-1:0] residue_q;
  logic [CHUNK_PAIRS-1:0] residue_pairs_q;  // pairs held in residue_q, thermometer
  logic flush_pending_q;
  logic [CHUNK_WIDTH-1:0] residue_mask;
  logic [CHUNK_WIDTH-1:0] merged;
  logic [CHUNK_PAIRS-1:0] next_residue_pairs;
  logic beat_valid;
  logic beat_last;
  logic [CHUNK_WIDTH-1:0] beat_data;
  logic gear_advance;

  // OUTPUT REGISTER
  logic out_valid_q;
  logic [OUT_DATA_WIDTH-1:0] out_data_q;
  logic out_sop_q;
  logic out_last_q;
  logic sop_pending_q;
  logic out_free;
  logic out_load;

  // JOB SEQUENCE
  assign start_rec = ext_buf_rec[buf_ptr_q];
  assign job_ready = (state_q == OUT_IDLE) && (ext_buf_state[buf_ptr_q] == HD_OUTPUT);
  assign job_start = job_ready && !start_rec.aborted;
  assign abort_start = job_ready && start_rec.aborted;
  assign last_beat_done = hard_tvalid && hard_tready && hard_tlast;
  assign crc_done = crc_out_valid[buf_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= OUT_IDLE;
      buf_ptr_q <= '0;
    end else begin
      unique case (state_q)
        OUT_IDLE: begin
          if (abort_start) begin
            state_q <= OUT_FINISH;
          end else if (job_start) begin
            state_q <= OUT_STREAM;
          end
        end
        OUT_STREAM: begin
          if (last_beat_done) begin
            state_q <= OUT_WAIT_CRC;
          end
        end
        OUT_WAIT_CRC: begin
          if (crc_done) begin
            state_q <= OUT_FINISH;
          end
        end
        OUT_FINISH: begin
          state_q   <= OUT_IDLE;
          buf_ptr_q <= ~buf_ptr_q;
        end
        default: begin
          state_q <= OUT_IDLE;
        end
      endcase
    end
  end

  // Job record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_slot_q <= '0;
      job_tag_q <= '0;
      job_halves_q <= '0;
      job_stop_q <= STOP_NONE;
      job_status_q <= STATUS_OK;
      job_seg_len_q <= '0;
      job_last_lane_q <= '0;
    end else if (job_ready) begin
      job_slot_q <= start_rec.slot;
      job_tag_q <= start_rec.tag;
      job_halves_q <= start_rec.halves;
      job_stop_q <= start_rec.stop;
      job_status_q <= start_rec.aborted ? STATUS_ABORTED : STATUS_OK;
      job_seg_len_q <= start_rec.seg_len;
      job_last_lane_q <= ~(lane_t'('1) << start_rec.log2p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_crc_pass_q <= 1'b0;
    end else if (job_ready) begin
      job_crc_pass_q <= 1'b0;
    end else if ((state_q == OUT_WAIT_CRC) && crc_done) begin
      job_crc_pass_q <= crc_out_pass[buf_ptr_q];
    end
  end

  assign output_ext_release_valid = (state_q == OUT_FINISH);
  assign output_ext_release_buf = buf_ptr_q;
  assign output_ring_finish_valid = (state_q == OUT_FINISH);
  assign output_ring_finish = '{
          slot: job_slot_q,
          status: job_status_q,
          halves: job_halves_q,
          crc_pass: job_crc_pass_q,
          stop: job_stop_q
      };

  // READ REQUESTS
  // Chunks are requested lane by lane, each lane from offset 0, while FIFO credit lasts.
  assign req_job_last = req_lane_last_q && req_chunk_last_q;
  assign req_total = PAIRS_WIDTH'(req_shift_q) + req_pairs_q;
  assign req_emit = req_total[SHIFT_WIDTH] || req_job_last;
  assign req_tail = req_job_last && req_total[SHIFT_WIDTH] && (req_total[SHIFT_WIDTH-1:0] != '0);

  assign output_ext_hd_rd_valid = (state_q == OUT_STREAM) && !req_done_q
      && (outstanding_q != CREDIT_WIDTH'(FIFO_DEPTH));
  assign output_ext_hd_rd_buf = buf_ptr_q;
  assign output_ext_hd_rd_addr = req_addr_q;
  assign req_grant = output_ext_hd_rd_valid && ext_output_hd_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_lane_q <= '0;
      req_addr_q <= '0;
      req_shift_q <= '0;
      req_lane_last_q <= 1'b0;
      req_done_q <= 1'b0;
    end else if (job_start) begin
      req_lane_q <= '0;
      req_addr_q <= '0;
      req_shift_q <= '0;
      req_lane_last_q <= (start_rec.log2p == '0);
      req_done_q <= 1'b0;
    end else if (req_grant) begin
      if (!req_chunk_last_q) begin
        req_addr_q <= req_addr_q + 1'b1;
      end else if (req_lane_last_q) begin
        req_done_q <= 1'b1;
      end else begin
        req_lane_q <= req_lane_q + 1'b1;
        req_addr_q <= '0;
        req_shift_q <= req_total[SHIFT_WIDTH-1:0];
        req_lane_last_q <= (req_lane_q + 1'b1 == job_last_lane_q);
      end
    end
  end

  // Lane remainder, with the chunk length kept in flops to keep the compare off the grant path
  always_comb begin
    req_remain_next = req_remain_q - blk_len_t'(CHUNK_WIDTH);
    if (job_start) begin
      req_remain_next = start_rec.seg_len;
    end else if (req_chunk_last_q) begin
      req_remain_next = job_seg_len_q;
    end
  end

  assign req_remain_short = (req_remain_next <= blk_len_t'(CHUNK_WIDTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_remain_q <= '0;
      req_chunk_last_q <= 1'b0;
      req_pairs_q <= '0;
    end else if (job_start || req_grant) begin
      req_remain_q <= req_remain_next;
      req_chunk_last_q <= req_remain_short;
      req_pairs_q <= req_remain_short ? req_remain_next[PAIRS_WIDTH:1] : PAIRS_WIDTH'(CHUNK_PAIRS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (req_grant != fifo_pop) begin
      outstanding_q <= req_grant ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // READ DATA STAGE
  // Metadata of a granted request lines up with the read data one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= req_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (req_grant) begin
      read_lane_q <= req_lane_q;
      read_pairs_q <= req_pairs_q;
      read_shift_q <= req_shift_q;
      read_shift_next_q <= req_total[SHIFT_WIDTH-1:0];
      read_emit_q <= req_emit;
      read_job_last_q <= req_job_last;
      read_tail_q <= req_tail;
    end
  end

  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_lane_chunk
    for (genvar pair = 0; pair < CHUNK_PAIRS; pair++) begin : g_pair
      assign lane_chunk[lane][2*pair]   = ext_hd_rd_even[lane*CHUNK_PAIRS+pair];
      assign lane_chunk[lane][2*pair+1] = ext_hd_rd_odd[lane*CHUNK_PAIRS+pair];
    end
  end

  // Positions past the lane's end are cleared so that bits beyond K leave as zero.
  for (genvar pair = 0; pair < CHUNK_PAIRS; pair++) begin : g_read_mask
    assign read_mask[2*pair+:2] = {2{PAIRS_WIDTH'(pair) < read_pairs_q}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid_q <= 1'b0;
    end else begin
      chunk_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      chunk_data_q <= lane_chunk[read_lane_q] & read_mask;
      chunk_shift_q <= read_shift_q;
      chunk_shift_next_q <= read_shift_next_q;
      chunk_emit_q <= read_emit_q;
      chunk_job_last_q <= read_job_last_q;
      chunk_tail_q <= read_tail_q;
    end
  end

  // Rotate the chunk to its place in the beat, the wrapped part fills the next beat.
  assign chunk_shift_bits = {1'b0, chunk_shift_q, 1'b0};
  assign chunk_rotated = (chunk_data_q << chunk_shift_bits)
      | (chunk_data_q >> ((SHIFT_WIDTH + 2)'(CHUNK_WIDTH) - chunk_shift_bits));

  // CHUNK FIFO
  assign fifo_push_data = {
    chunk_rotated, chunk_shift_next_q, chunk_emit_q, chunk_job_last_q, chunk_tail_q
  };

  htd_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(ENTRY_WIDTH)
  ) u_chunk_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(chunk_valid_q),
      .push_ready(fifo_push_ready),
      .push_data (fifo_push_data),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_pop_data),
      .count     (fifo_count)
  );

  assign {head_rotated, head_shift_next, head_emit, head_job_last, head_tail} = fifo_pop_data;

  // GEARBOX
  // Below the residue length the beat takes the residue, above it the rotated chunk.
  for (genvar pair = 0; pair < CHUNK_PAIRS; pair++) begin : g_residue_mask
    assign residue_mask[2*pair+:2] = {2{residue_pairs_q[pair]}};
  end

  assign next_residue_pairs = ~(CHUNK_PAIRS'('1) << head_shift_next);
  assign merged = (residue_q & residue_mask) | (head_rotated & ~residue_mask);
  assign beat_valid = flush_pending_q || (fifo_pop_valid && head_emit);
  assign beat_last = flush_pending_q || (head_job_last && !head_tail);
  assign beat_data = flush_pending_q ? residue_q : merged;
  assign out_free = !out_valid_q || hard_tready;
  assign gear_advance = (flush_pending_q || fifo_pop_valid) && (!beat_valid || out_free);
  assign fifo_pop = gear_advance && !flush_pending_q;

  always_ff @(posedge clk) begin
    if (job_start) begin
      residue_q <= '0;
    end else if (gear_advance) begin
      if (flush_pending_q) begin
        residue_q <= '0;
      end else if (head_emit) begin
        residue_q <= head_rotated & residue_mask;
      end else begin
        residue_q <= merged;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_pairs_q <= '0;
      flush_pending_q <= 1'b0;
    end else if (job_start) begin
      residue_pairs_q <= '0;
      flush_pending_q <= 1'b0;
    end else begin
      if (fifo_pop) begin
        residue_pairs_q <= next_residue_pairs;
      end
      if (fifo_pop && head_tail) begin
        flush_pending_q <= 1'b1;
      end else if (gear_advance && flush_pending_q) begin
        flush_pending_q <= 1'b0;
      end
    end
  end

  // OUTPUT REGISTER
  assign out_load = gear_advance && beat_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_sop_q <= 1'b0;
      out_last_q <= 1'b0;
      sop_pending_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_sop_q   <= sop_pending_q;
        out_last_q  <= beat_last;
      end else if (hard_tready) begin
        out_valid_q <= 1'b0;
      end
      if (job_start) begin
        sop_pending_q <= 1'b1;
      end else if (out_load) begin
        sop_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= beat_data;
    end
  end

  assign hard_tvalid = out_valid_q;
  assign hard_tdata  = out_data_q;
  assign hard_tuser  = {out_sop_q, job_tag_q};
  assign hard_tlast  = out_last_q;

endmodule
