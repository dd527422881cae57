// Assertions on the hard-decision output stream and job completion.

// Assertions sample the reset that the unit uses asynchronously.
// verilator lint_off SYNCASYNCNET
module htd_output_checker
  import htd_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // The ports mirror the unit and not every one is checked.
    input logic                           clk,
    input logic                           rst_n,
    input logic                           hard_tvalid,
    input logic                           hard_tready,
    input logic      [OUT_DATA_WIDTH-1:0] hard_tdata,
    input logic      [OUT_USER_WIDTH-1:0] hard_tuser,
    input logic                           hard_tlast,
    input hd_state_e [   NUM_HD_BUFS-1:0] ext_buf_state,
    input job_rec_t  [   NUM_HD_BUFS-1:0] ext_buf_rec,
    input logic                           output_ext_hd_rd_valid,
    input hd_buf_t                        output_ext_hd_rd_buf,
    input hd_addr_t                       output_ext_hd_rd_addr,
    input logic                           ext_output_hd_gnt,
    input logic      [ HD_WORD_WIDTH-1:0] ext_hd_rd_even,
    input logic      [ HD_WORD_WIDTH-1:0] ext_hd_rd_odd,
    input logic      [   NUM_HD_BUFS-1:0] crc_out_valid,
    input logic      [   NUM_HD_BUFS-1:0] crc_out_pass,
    input logic                           output_ext_release_valid,
    input hd_buf_t                        output_ext_release_buf,
    input logic                           output_ring_finish_valid,
    input finish_t                        output_ring_finish,
    // verilator lint_on UNUSEDSIGNAL

    // INTERNAL
    input logic chunk_push_valid,
    input logic chunk_push_ready
);

  localparam int unsigned BEAT_SHIFT = $clog2(OUT_DATA_WIDTH);

  hd_buf_t buf_ptr_q;  // buffer expected next, kept apart from the unit's own pointer
  blk_len_t beat_count_q;
  logic last_seen_q;
  logic last_beat_q;  // last beat accepted since the previous finish
  logic [NUM_HD_BUFS-1:0] finished_q;  // finish given while the buffer holds its job
  hd_buf_t finish_buf_q;  // buffer of the next finish, jobs finish in buffer order
  // verilator lint_off UNUSEDSIGNAL
  job_rec_t rec;  // decoder fields are not checked here
  // verilator lint_on UNUSEDSIGNAL
  blk_len_t expected_beats;
  logic [BEAT_SHIFT-1:0] tail_bits;
  logic beat_fire;
  logic sop;

  assign rec = ext_buf_rec[buf_ptr_q];
  assign expected_beats = (rec.k + blk_len_t'(OUT_DATA_WIDTH - 1)) >> BEAT_SHIFT;
  assign tail_bits = rec.k[BEAT_SHIFT-1:0];
  assign beat_fire = hard_tvalid && hard_tready;
  assign sop = hard_tuser[TAG_WIDTH];

  // PACKET TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ptr_q <= '0;
      beat_count_q <= '0;
      last_seen_q <= 1'b0;
    end else if (output_ext_release_valid) begin
      buf_ptr_q <= ~buf_ptr_q;
      beat_count_q <= '0;
      last_seen_q <= 1'b0;
    end else if (beat_fire) begin
      beat_count_q <= beat_count_q + 1'b1;
      if (hard_tlast) begin
        last_seen_q <= 1'b1;
      end
    end
  end

  // FINISH TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_beat_q  <= 1'b0;
      finish_buf_q <= '0;
    end else if (output_ring_finish_valid) begin
      last_beat_q  <= 1'b0;
      finish_buf_q <= ~finish_buf_q;
    end else if (beat_fire && hard_tlast) begin
      last_beat_q <= 1'b1;
    end
  end

  for (genvar buffer = 0; buffer < NUM_HD_BUFS; buffer++) begin : g_finished
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        finished_q[buffer] <= 1'b0;
      end else if (ext_buf_state[buffer] != HD_OUTPUT) begin
        finished_q[buffer] <= 1'b0;
      end else if (output_ring_finish_valid && finish_buf_q == hd_buf_t'(buffer)) begin
        finished_q[buffer] <= 1'b1;
      end
    end

    a_buffer_left_after_finish :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        ext_buf_state[buffer] == HD_OUTPUT
    ) && ext_buf_state[buffer] != HD_OUTPUT |-> finished_q[buffer]);
  end

  // RESET
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !hard_tvalid);

  // AXI4-STREAM
  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_tvalid && !hard_tready |=> hard_tvalid && $stable(
      hard_tdata
  ) && $stable(
      hard_tuser
  ) && $stable(
      hard_tlast
  ));

  a_beat_from_closed_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> ext_buf_state[buf_ptr_q] == HD_OUTPUT && !rec.aborted && !last_seen_q);

  a_sop_on_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> sop == (beat_count_q == '0));

  a_last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> hard_tlast == (beat_count_q + 1'b1 == expected_beats));

  a_tag_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> hard_tuser[TAG_WIDTH-1:0] == rec.tag);

  a_zero_past_k :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && hard_tlast && (tail_bits != '0) |-> (hard_tdata >> tail_bits) == '0);

  // READ REQUESTS
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_hd_rd_valid && !ext_output_hd_gnt |=> output_ext_hd_rd_valid
          && $stable(
      output_ext_hd_rd_buf
  ) && $stable(
      output_ext_hd_rd_addr
  ));

  a_request_own_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_hd_rd_valid |-> output_ext_hd_rd_buf == buf_ptr_q
          && output_ext_hd_rd_addr < hd_addr_t'(HD_WORDS));

  a_chunk_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_push_valid |-> chunk_push_ready);

  // COMPLETION
  a_finish_once_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ring_finish_valid |-> ext_buf_state[finish_buf_q] == HD_OUTPUT
          && !finished_q[finish_buf_q]);

  a_finish_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ring_finish_valid && output_ring_finish.status == STATUS_OK |-> last_beat_q);

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_release_valid |-> output_ext_release_buf == buf_ptr_q
          && ext_buf_state[buf_ptr_q] == HD_OUTPUT);

  a_release_after_last_and_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_release_valid && !rec.aborted |-> last_seen_q && crc_out_valid[buf_ptr_q]
          && output_ring_finish.status == STATUS_OK
          && output_ring_finish.crc_pass == crc_out_pass[buf_ptr_q]);

  a_abort_without_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_release_valid && rec.aborted |-> beat_count_q == '0
          && output_ring_finish.status == STATUS_ABORTED && !output_ring_finish.crc_pass);

  a_finish_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ring_finish_valid |-> output_ring_finish.slot == rec.slot
          && output_ring_finish.halves == rec.halves && output_ring_finish.stop == rec.stop);

endmodule
