// Smoke testbench for the extrinsic memory and the output unit.

`timescale 1ns / 1ps

module tb_ext_output;
  import htd_pkg::*;

  localparam int unsigned BEAT_BITS = OUT_DATA_WIDTH;
  localparam int unsigned TIMEOUT_CYCLES = 400000;

  typedef struct {
    int k;
    int log2p;
    int seg_len;
    int tag;
    int slot;
    int halves;
    int stop;
    bit aborted;
    bit crc_pass;
    int buffer;
    bit timed;  // first to last beat measured with full ready
  } job_t;

  typedef enum int {
    CRC_RANDOM,
    CRC_AT_CLOSE,
    CRC_IN_STALL,
    CRC_AFTER_LAST
  } crc_plan_e;

  typedef struct {
    int beats_seen;
    longint finish_cycle;
    longint last_beat_cycle;
  } finish_record_t;

  // DUT PORTS
  logic clk;
  logic rst_n = 1'b1;  // falls at time zero
  job_cfg_t ctrl_job_cfg;
  half_cfg_t ctrl_half_cfg;
  logic ctrl_half_start;
  logic ctrl_dp_flush;
  agu_issue_t agu_issue;
  ext_row_t ext_perm_rd_even;
  ext_row_t ext_perm_rd_odd;
  ext_write_t perm_ext_wr;
  siso_out_t siso_out;
  logic ext_ctrl_half_done;
  logic ext_ctrl_agree;
  logic ctrl_ext_alloc_valid;
  hd_buf_t ctrl_ext_alloc_buf;
  job_rec_t ctrl_ext_alloc_rec;
  logic ctrl_ext_close_valid;
  hd_buf_t ctrl_ext_close_buf;
  job_rec_t ctrl_ext_close_rec;
  logic output_ext_release_valid;
  hd_buf_t output_ext_release_buf;
  hd_state_e [NUM_HD_BUFS-1:0] ext_buf_state;
  job_rec_t [NUM_HD_BUFS-1:0] ext_buf_rec;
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
  logic hard_tvalid;
  logic hard_tready;
  logic [OUT_DATA_WIDTH-1:0] hard_tdata;
  logic [OUT_USER_WIDTH-1:0] hard_tuser;
  logic hard_tlast;
  logic output_ring_finish_valid;
  finish_t output_ring_finish;

  // TESTBENCH STATE
  int pass_count = 0;
  int fail_count = 0;
  longint cycle = 0;
  int ready_percent = 100;
  bit crc_traffic = 0;
  job_t job_queue[$];
  bit expected_bits[NUM_HD_BUFS][K_MAX];
  logic [HD_WORD_WIDTH-1:0] hd_model[NUM_HD_BUFS][2][HD_WORDS];
  logic [HD_WORD_WIDTH-1:0] hd_known[NUM_HD_BUFS][2][HD_WORDS];
  ext_row_t ext_model[2][ROWS_MAX];
  longint crc_due[NUM_HD_BUFS];
  bit crc_due_pass[NUM_HD_BUFS];
  int beat_index = 0;
  int job_errors = 0;
  longint first_beat_cycle = 0;
  longint last_beat_cycle = 0;
  int next_buffer = 0;
  int jobs_closed = 0;
  int jobs_finished = 0;
  int crc_reads_checked = 0;
  int crc_read_errors = 0;
  bit crc_read_pending = 0;
  int crc_read_buffer;
  int crc_read_addr;

  // SCRIPTED STALLS AND CRC TIMING
  crc_plan_e crc_plan = CRC_RANDOM;  // for jobs closed from now on
  crc_plan_e job_crc_plan[NUM_HD_BUFS];
  int stall_beat = -1;  // beat of the head job that is held
  int stall_cycles = 0;
  int stall_left = 0;
  int stall_held = 0;  // cycles the beat was offered and refused
  int stall_held_last = 0;  // of those, with hard_tlast
  int stall_held_crc = 0;  // of those, with the job's CRC result in
  int stall_held_next = 0;  // of those, with the other buffer waiting for output
  finish_record_t finish_log[$];

  // DUT
  htd_ext_mem u_ext_mem (
      .clk                     (clk),
      .rst_n                   (rst_n),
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

  htd_output u_output (
      .clk                     (clk),
      .rst_n                   (rst_n),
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

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT_CYCLES) begin
      $display("FAIL timeout at cycle %0d", cycle);
      fail_count++;
      $display("%0d passed, %0d failed", pass_count, fail_count);
      $finish;
    end
  end

  // CHECK HELPERS
  task automatic check(input bit condition, input string name);
    if (condition) begin
      pass_count++;
      $display("PASS %s", name);
    end else begin
      fail_count++;
      $display("FAIL %s", name);
    end
  endtask

  // Largest P = 2^n up to NUM_SISO with K/P even and at least 32.
  function automatic int lanes_log2(input int k);
    int best = 0;
    for (int n = 1; (1 << n) <= NUM_SISO; n++) begin
      if ((k % (1 << n)) == 0 && ((k >> n) % 2) == 0 && (k >> n) >= 32) begin
        best = n;
      end
    end
    return best;
  endfunction

  function automatic job_rec_t make_rec(input job_t job);
    job_rec_t rec;
    rec = '0;
    rec.slot = slot_t'(job.slot);
    rec.tag = tag_t'(job.tag);
    rec.k = blk_len_t'(job.k);
    rec.log2p = log2p_t'(job.log2p);
    rec.seg_len = blk_len_t'(job.seg_len);
    rec.crc_poly = crc_t'($urandom);
    rec.halves = half_count_t'(job.halves);
    rec.stop = stop_reason_e'(job.stop);
    rec.last_interleaved = job.halves[0] == 1'b0;
    rec.aborted = job.aborted;
    return rec;
  endfunction

  task automatic idle_inputs();
    ctrl_job_cfg = '0;
    ctrl_half_cfg = '0;
    ctrl_half_start = 1'b0;
    ctrl_dp_flush = 1'b0;
    agu_issue = '0;
    perm_ext_wr = '0;
    siso_out = '0;
    ctrl_ext_alloc_valid = 1'b0;
    ctrl_ext_alloc_buf = '0;
    ctrl_ext_alloc_rec = '0;
    ctrl_ext_close_valid = 1'b0;
    ctrl_ext_close_buf = '0;
    ctrl_ext_close_rec = '0;
  endtask

  // WRITE-BACK DRIVER
  // Drives one write for a negedge-to-negedge cycle and mirrors it into the models.
  task automatic write_rows(input int row_even, input int row_odd, input ext_row_t data_even,
                            input ext_row_t data_odd, input bit last, input bit flush);
    int buffer;
    perm_ext_wr = '0;
    perm_ext_wr.valid = 1'b1;
    perm_ext_wr.last = last;
    perm_ext_wr.row_even = row_t'(row_even);
    perm_ext_wr.row_odd = row_t'(row_odd);
    perm_ext_wr.data_even = data_even;
    perm_ext_wr.data_odd = data_odd;
    ctrl_dp_flush = flush;
    if (!flush) begin
      buffer = int'(ctrl_job_cfg.hd_buf);
      ext_model[0][row_even] = data_even;
      ext_model[1][row_odd] = data_odd;
      for (int lane = 0; lane < NUM_SISO; lane++) begin
        int bit_even = lane * HD_ROWS_PER_WORD + (row_even % HD_ROWS_PER_WORD);
        int bit_odd = lane * HD_ROWS_PER_WORD + (row_odd % HD_ROWS_PER_WORD);
        hd_model[buffer][0][row_even/HD_ROWS_PER_WORD][bit_even] = data_even[lane].hard;
        hd_known[buffer][0][row_even/HD_ROWS_PER_WORD][bit_even] = 1'b1;
        hd_model[buffer][1][row_odd/HD_ROWS_PER_WORD][bit_odd]   = data_odd[lane].hard;
        hd_known[buffer][1][row_odd/HD_ROWS_PER_WORD][bit_odd]   = 1'b1;
      end
    end
    @(negedge clk);
    perm_ext_wr   = '0;
    ctrl_dp_flush = 1'b0;
  endtask

  function automatic ext_row_t random_row();
    ext_row_t row;
    for (int lane = 0; lane < NUM_SISO; lane++) begin
      row[lane].sys  = llr_t'($urandom);
      row[lane].ext  = ext_t'($urandom);
      row[lane].hard = 1'($urandom);
    end
    return row;
  endfunction

  task automatic alloc_buffer(input int buffer, input job_rec_t rec);
    ctrl_ext_alloc_valid = 1'b1;
    ctrl_ext_alloc_buf   = hd_buf_t'(buffer);
    ctrl_ext_alloc_rec   = rec;
    @(negedge clk);
    ctrl_ext_alloc_valid = 1'b0;
  endtask

  task automatic close_buffer(input int buffer, input job_rec_t rec);
    ctrl_ext_close_valid = 1'b1;
    ctrl_ext_close_buf   = hd_buf_t'(buffer);
    ctrl_ext_close_rec   = rec;
    @(negedge clk);
    ctrl_ext_close_valid = 1'b0;
  endtask

  task automatic wait_free(input int buffer);
    while (ext_buf_state[buffer] != HD_FREE) @(negedge clk);
  endtask

  // EXTRINSIC RAM AND AGREEMENT TESTS
  // Buffer 0 is held in decode for these tests and closed as aborted at the end.
  task automatic test_ext_ram();
    job_t job;
    int errors;
    ext_row_t held_even;
    ext_row_t held_odd;
    int row_even;
    int row_odd;

    job = '{
        k: 1024,
        log2p: lanes_log2(1024),
        seg_len: 0,
        tag: 8'h5a,
        slot: 3,
        halves: 2,
        stop: 0,
        aborted: 1'b1,
        crc_pass: 1'b0,
        buffer: 0,
        timed: 1'b0
    };
    job.seg_len = job.k >> job.log2p;
    wait_free(0);
    alloc_buffer(0, make_rec(job));
    ctrl_job_cfg.hd_buf = 1'b0;
    ctrl_job_cfg.log2p  = log2p_t'(1);

    // Fill every row, then read back in random order
    for (int row = 0; row < ROWS_MAX; row++) begin
      write_rows(row, ROWS_MAX - 1 - row, random_row(), random_row(), 1'b0, 1'b0);
    end
    errors = 0;
    ctrl_half_cfg.first_half = 1'b0;
    for (int read = 0; read < 200; read++) begin
      row_even = $urandom_range(ROWS_MAX - 1);
      row_odd = $urandom_range(ROWS_MAX - 1);
      agu_issue = '0;
      agu_issue.valid = 1'b1;
      agu_issue.row_even = row_t'(row_even);
      agu_issue.row_odd = row_t'(row_odd);
      @(negedge clk);
      agu_issue = '0;
      if (ext_perm_rd_even !== ext_model[0][row_even]) errors++;
      if (ext_perm_rd_odd !== ext_model[1][row_odd]) errors++;
    end
    check(errors == 0, "ext_ram_readback");

    // Half 0 must not read
    held_even = ext_perm_rd_even;
    held_odd = ext_perm_rd_odd;
    ctrl_half_cfg.first_half = 1'b1;
    errors = 0;
    for (int read = 0; read < 20; read++) begin
      agu_issue = '0;
      agu_issue.valid = 1'b1;
      agu_issue.row_even = row_t'($urandom_range(ROWS_MAX - 1));
      agu_issue.row_odd = row_t'($urandom_range(ROWS_MAX - 1));
      @(negedge clk);
      if (ext_perm_rd_even !== held_even || ext_perm_rd_odd !== held_odd) errors++;
    end
    agu_issue = '0;
    ctrl_half_cfg.first_half = 1'b0;
    check(errors == 0, "ext_ram_no_read_in_half0");

    test_agreement();

    close_buffer(0, make_rec(job));
    job.buffer = 0;
    job_queue.push_back(job);
    jobs_closed++;
    next_buffer = 1;
  endtask

  // One SISO output step with an optional mismatch in one lane.
  task automatic siso_step(input int mismatch_lane, input bit odd);
    siso_out = '0;
    siso_out.valid = 1'b1;
    for (int lane = 0; lane < NUM_SISO; lane++) begin
      siso_out.lane[lane].even.hard = 1'($urandom);
      siso_out.lane[lane].odd.hard = 1'($urandom);
      siso_out.lane[lane].old_hard_even = siso_out.lane[lane].even.hard;
      siso_out.lane[lane].old_hard_odd = siso_out.lane[lane].odd.hard;
    end
    if (mismatch_lane >= 0) begin
      if (odd) begin
        siso_out.lane[mismatch_lane].old_hard_odd = !siso_out.lane[mismatch_lane].odd.hard;
      end else begin
        siso_out.lane[mismatch_lane].old_hard_even = !siso_out.lane[mismatch_lane].even.hard;
      end
    end
  endtask

  // Runs a half of a few steps and returns whether half done came with agree.
  task automatic run_half(input int mismatch_lane, input int mismatch_step, input bit odd,
                          input bit mismatch_with_last, output bit done_seen,
                          output bit agree_seen);
    ctrl_half_start = 1'b1;
    @(negedge clk);
    ctrl_half_start = 1'b0;
    for (int step = 0; step < 8; step++) begin
      siso_step((step == mismatch_step) ? mismatch_lane : -1, odd);
      @(negedge clk);
    end
    siso_out = '0;
    for (int step = 0; step < 3; step++) begin
      write_rows(step, step, random_row(), random_row(), 1'b0, 1'b0);
    end
    if (mismatch_with_last) siso_step(mismatch_lane, odd);
    write_rows(3, 3, random_row(), random_row(), 1'b1, 1'b0);
    siso_out   = '0;
    done_seen  = ext_ctrl_half_done;
    agree_seen = ext_ctrl_agree;
    @(negedge clk);
    if (ext_ctrl_half_done) done_seen = 1'b0;
  endtask

  task automatic test_agreement();
    bit done_seen;
    bit agree_seen;
    bit ok;

    // P = 2 here, so lanes 2 and up are ignored
    run_half(-1, 0, 1'b0, 1'b0, done_seen, agree_seen);
    check(done_seen && agree_seen, "agree_clean_half");
    run_half(1, 3, 1'b1, 1'b0, done_seen, agree_seen);
    check(done_seen && !agree_seen, "agree_mismatch_odd");
    run_half(0, 7, 1'b0, 1'b0, done_seen, agree_seen);
    check(done_seen && !agree_seen, "agree_mismatch_even");
    run_half(2, 2, 1'b0, 1'b0, done_seen, agree_seen);
    check(done_seen && agree_seen, "agree_ignores_lane_2");
    run_half(NUM_SISO - 1, 5, 1'b1, 1'b0, done_seen, agree_seen);
    check(done_seen && agree_seen, "agree_ignores_last_lane");
    run_half(1, -1, 1'b1, 1'b1, done_seen, agree_seen);
    check(done_seen && !agree_seen, "agree_mismatch_with_last_write");
    run_half(-1, 0, 1'b0, 1'b0, done_seen, agree_seen);
    check(done_seen && agree_seen, "agree_cleared_at_half_start");

    // A flushed last write gives no done pulse
    ok = 1'b1;
    write_rows(5, 5, random_row(), random_row(), 1'b1, 1'b1);
    for (int wait_cycle = 0; wait_cycle < 3; wait_cycle++) begin
      if (ext_ctrl_half_done) ok = 1'b0;
      @(negedge clk);
    end
    check(ok, "flush_drops_half_done");
  endtask

  // DECODED JOBS
  task automatic run_job(input int k, input bit aborted, input int pattern, input bit timed,
                         input int max_gap);
    job_t job;
    int buffer;
    int rows;
    int order_even[$];
    int order_odd[$];
    ext_row_t data_even;
    ext_row_t data_odd;
    job_rec_t rec;

    buffer = next_buffer;
    next_buffer ^= 1;
    job.k = k;
    job.log2p = lanes_log2(k);
    job.seg_len = k >> job.log2p;
    job.tag = $urandom_range(255);
    job.slot = $urandom_range(15);
    job.halves = $urandom_range(1, 16);
    job.stop = $urandom_range(3);
    job.aborted = aborted;
    job.crc_pass = 1'($urandom);
    job.buffer = buffer;
    job.timed = timed;
    rows = job.seg_len / 2;

    wait_free(buffer);
    for (int position = 0; position < K_MAX; position++) begin
      unique case (pattern)
        0: expected_bits[buffer][position] = 1'($urandom);
        1: expected_bits[buffer][position] = 1'b1;
        default: expected_bits[buffer][position] = position[0] ^ position[6];
      endcase
    end
    rec = make_rec(job);
    alloc_buffer(buffer, rec);
    ctrl_job_cfg.hd_buf = hd_buf_t'(buffer);
    ctrl_job_cfg.log2p  = log2p_t'(job.log2p);

    for (int row = 0; row < rows; row++) begin
      order_even.push_back(row);
      order_odd.push_back(row);
    end
    order_even.shuffle();
    order_odd.shuffle();
    for (int step = 0; step < rows; step++) begin
      data_even = random_row();
      data_odd  = random_row();
      for (int lane = 0; lane < (1 << job.log2p); lane++) begin
        data_even[lane].hard = expected_bits[buffer][lane*job.seg_len+2*order_even[step]];
        data_odd[lane].hard  = expected_bits[buffer][lane*job.seg_len+2*order_odd[step]+1];
      end
      write_rows(order_even[step], order_odd[step], data_even, data_odd, step == rows - 1, 1'b0);
      repeat ($urandom_range(max_gap)) @(negedge clk);
    end
    @(negedge clk);
    close_buffer(buffer, rec);
    job_queue.push_back(job);
    jobs_closed++;
    job_crc_plan[buffer] = crc_plan;
    if (!aborted) begin
      unique case (crc_plan)
        CRC_RANDOM: crc_due[buffer] = cycle + $urandom_range(200);
        CRC_AT_CLOSE: crc_due[buffer] = cycle;
        default: crc_due[buffer] = -1;
      endcase
      crc_due_pass[buffer] = job.crc_pass;
    end
  endtask

  task automatic wait_jobs_done();
    while (jobs_finished != jobs_closed) @(negedge clk);
  endtask

  // STALLED BEATS
  // Jobs are closed back to back and one beat of the first is refused for the given cycles.
  // A beat of -1 means the last one.
  task automatic run_stalled_jobs(input int k_list[$], input int beat, input int cycles,
                                  input crc_plan_e plan, input string name);
    int beats;
    int held_beat;
    bit quiet;
    finish_record_t record;

    wait_jobs_done();
    beats = (k_list[0] + BEAT_BITS - 1) / BEAT_BITS;
    held_beat = (beat < 0) ? beats - 1 : beat;
    finish_log.delete();
    stall_beat = held_beat;
    stall_cycles = cycles;
    stall_left = cycles;
    stall_held = 0;
    stall_held_last = 0;
    stall_held_crc = 0;
    stall_held_next = 0;

    // Later jobs have their CRC results at close
    crc_plan = plan;
    foreach (k_list[index]) begin
      run_job(k_list[index], 1'b0, index % 3, 1'b0, 0);
      crc_plan = CRC_AT_CLOSE;
    end
    crc_plan = CRC_RANDOM;
    wait_jobs_done();
    stall_left = 0;

    // Stall placed as planned
    check(stall_held == cycles && stall_held_last == ((held_beat == beats - 1) ? cycles : 0),
          $sformatf("%s_held_%0d_cycles", name, stall_held));
    unique case (plan)
      CRC_AT_CLOSE: check(stall_held_crc == cycles, $sformatf("%s_crc_before_stall", name));
      CRC_IN_STALL:
      check(stall_held_crc > 0 && stall_held_crc < cycles, $sformatf(
            "%s_crc_during_stall", name));
      default: check(stall_held_crc == 0, $sformatf("%s_crc_after_stall", name));
    endcase
    if (k_list.size() > 1) begin
      check(stall_held_next > 0, $sformatf("%s_next_job_waiting", name));
    end

    // Finish of every job after its own last beat
    check(finish_log.size() == k_list.size(), $sformatf("%s_%0d_finishes", name, finish_log.size()));
    foreach (k_list[index]) begin
      if (finish_log.size() > 0) begin
        record = finish_log.pop_front();
        check(record.beats_seen == (k_list[index] + BEAT_BITS - 1) / BEAT_BITS
              && record.last_beat_cycle >= 0 && record.finish_cycle > record.last_beat_cycle,
              $sformatf("%s_job%0d_finish_after_last_beat", name, index));
      end
    end

    // No beat left over
    quiet = 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (hard_tvalid) quiet = 1'b0;
    end
    check(quiet, $sformatf("%s_no_extra_beat", name));
  endtask

  // CRC RESULT DRIVER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_out_valid <= '0;
      crc_out_pass  <= '0;
    end else begin
      for (int buffer = 0; buffer < NUM_HD_BUFS; buffer++) begin
        if (output_ext_release_valid && output_ext_release_buf == hd_buf_t'(buffer)) begin
          crc_out_valid[buffer] <= 1'b0;
          crc_due[buffer] = -1;
        end else if (crc_due[buffer] >= 0 && cycle >= crc_due[buffer]) begin
          crc_out_valid[buffer] <= 1'b1;
          crc_out_pass[buffer]  <= crc_due_pass[buffer];
        end
      end
    end
  end

  // SECOND-PASS READ TRAFFIC
  // Random reads of closed buffers compete with the output unit and are checked against the model.
  always @(negedge clk) begin
    if (crc_read_pending) begin
      for (int parity = 0; parity < 2; parity++) begin
        automatic logic [HD_WORD_WIDTH-1:0] data;
        data = parity == 0 ? ext_hd_rd_even : ext_hd_rd_odd;
        if (((data ^ hd_model[crc_read_buffer][parity][crc_read_addr])
             & hd_known[crc_read_buffer][parity][crc_read_addr]) != '0) begin
          crc_read_errors++;
        end
      end
      crc_reads_checked++;
    end
    crc_read_pending = 1'b0;
    crc_ext_hd_rd_valid = 1'b0;
    if (rst_n && crc_traffic && ($urandom_range(99) < 30)) begin
      automatic int buffer = $urandom_range(NUM_HD_BUFS - 1);
      if (ext_buf_state[buffer] == HD_OUTPUT) begin
        crc_ext_hd_rd_valid = 1'b1;
        crc_ext_hd_rd_buf = hd_buf_t'(buffer);
        crc_ext_hd_rd_addr = hd_addr_t'($urandom_range(HD_WORDS - 1));
        crc_read_pending = 1'b1;
        crc_read_buffer = buffer;
        crc_read_addr = int'(crc_ext_hd_rd_addr);
      end
    end
    hard_tready = ($urandom_range(99) < ready_percent);

    // Scripted stall of the head job
    if (rst_n && stall_left > 0 && hard_tvalid && beat_index == stall_beat
        && job_queue.size() > 0) begin
      automatic int buffer = job_queue[0].buffer;
      if (stall_held == 0 && job_crc_plan[buffer] == CRC_IN_STALL) begin
        crc_due[buffer] = cycle + stall_cycles / 2;
      end
      if (hard_tlast) stall_held_last++;
      if (crc_out_valid[buffer]) stall_held_crc++;
      if (ext_buf_state[buffer ^ 1] == HD_OUTPUT) stall_held_next++;
      stall_held++;
      stall_left--;
      hard_tready = 1'b0;
    end
  end

  // OUTPUT MONITOR
  // Expected bits come from the stimulus, position 64n+b on bit b of beat n.
  always @(posedge clk) begin
    if (rst_n && hard_tvalid && hard_tready) begin
      if (job_queue.size() == 0) begin
        $display("FAIL beat with no closed job");
        fail_count++;
      end else begin
        automatic job_t job = job_queue[0];
        automatic int   beats = (job.k + BEAT_BITS - 1) / BEAT_BITS;
        if (beat_index == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        for (int bit_index = 0; bit_index < BEAT_BITS; bit_index++) begin
          automatic int position = beat_index * BEAT_BITS + bit_index;
          automatic bit expected = (position < job.k) ? expected_bits[job.buffer][position] : 1'b0;
          if (hard_tdata[bit_index] !== expected) begin
            if (job_errors < 4) begin
              $display("  job k=%0d beat %0d bit %0d: got %b expected %b", job.k, beat_index,
                       bit_index, hard_tdata[bit_index], expected);
            end
            job_errors++;
          end
        end
        if (hard_tuser !== {beat_index == 0, tag_t'(job.tag)}) job_errors++;
        if (hard_tlast !== (beat_index == beats - 1)) job_errors++;
        if (job.aborted) job_errors++;
        if (beat_index == beats - 1 && job_crc_plan[job.buffer] == CRC_AFTER_LAST) begin
          crc_due[job.buffer] = cycle + 4;
        end
        beat_index++;
      end
    end

    if (rst_n && output_ring_finish_valid) begin
      if (job_queue.size() == 0) begin
        $display("FAIL finish with no closed job");
        fail_count++;
      end else begin
        automatic job_t job = job_queue.pop_front();
        automatic int beats = job.aborted ? 0 : (job.k + BEAT_BITS - 1) / BEAT_BITS;
        automatic string name;
        if (beat_index != beats) job_errors++;
        finish_log.push_back('{beat_index, cycle, beats > 0 ? last_beat_cycle : -1});
        if (output_ring_finish.slot !== slot_t'(job.slot)) job_errors++;
        if (output_ring_finish.status !== (job.aborted ? STATUS_ABORTED : STATUS_OK)) job_errors++;
        if (output_ring_finish.halves !== half_count_t'(job.halves)) job_errors++;
        if (output_ring_finish.crc_pass !== (job.aborted ? 1'b0 : job.crc_pass)) job_errors++;
        if (output_ring_finish.stop !== stop_reason_e'(job.stop)) job_errors++;
        if (output_ext_release_buf !== hd_buf_t'(job.buffer)) job_errors++;
        name = $sformatf("job_k%0d_p%0d", job.k, 1 << job.log2p);
        if (job.aborted) name = {name, "_aborted"};
        check(job_errors == 0, name);
        if (job.timed) begin
          // One beat per cycle, plus at most one bubble per lane boundary
          automatic int span = int'(last_beat_cycle - first_beat_cycle) + 1;
          check(span <= beats + (1 << job.log2p) - 1, $sformatf(
                "throughput_k%0d_%0d_beats_in_%0d_cycles", job.k, beats, span));
        end
        job_errors = 0;
        beat_index = 0;
        jobs_finished++;
      end
    end
  end

  // MAIN SEQUENCE
  initial begin
    int k_list[$];
    int count;
    idle_inputs();
    crc_ext_hd_rd_valid = 1'b0;
    crc_ext_hd_rd_buf = '0;
    crc_ext_hd_rd_addr = '0;
    hard_tready = 1'b0;
    for (int buffer = 0; buffer < NUM_HD_BUFS; buffer++) begin
      crc_due[buffer] = -1;
      for (int parity = 0; parity < 2; parity++) begin
        for (int word = 0; word < HD_WORDS; word++) begin
          hd_known[buffer][parity][word] = '0;
          hd_model[buffer][parity][word] = '0;
        end
      end
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    check(hard_tvalid === 1'b0, "tvalid_low_in_reset");
    rst_n = 1'b1;
    @(negedge clk);

    test_ext_ram();
    wait_jobs_done();

    // Full ready, no competing reads
    run_job(6144, 1'b0, 0, 1'b1, 0);
    wait_jobs_done();
    run_job(1056, 1'b0, 1, 1'b1, 0);
    wait_jobs_done();
    run_job(40, 1'b0, 1, 1'b1, 0);
    wait_jobs_done();
    run_job(2112, 1'b0, 2, 1'b1, 0);
    wait_jobs_done();

    // Single held beats, full ready otherwise
    run_stalled_jobs('{1056}, -1, 12, CRC_AT_CLOSE, "stall_last_crc_before");
    run_stalled_jobs('{1056}, -1, 12, CRC_IN_STALL, "stall_last_crc_during");
    run_stalled_jobs('{1056}, -1, 12, CRC_AFTER_LAST, "stall_last_crc_after");
    run_stalled_jobs('{1056}, -1, 2, CRC_AT_CLOSE, "stall_last_2_crc_before");
    run_stalled_jobs('{1056}, -1, 1, CRC_AT_CLOSE, "stall_last_1_crc_before");
    run_stalled_jobs('{6144}, -1, 40, CRC_AT_CLOSE, "stall_last_k6144_crc_before");
    run_stalled_jobs('{40}, 0, 12, CRC_AT_CLOSE, "stall_single_crc_before");
    run_stalled_jobs('{40}, 0, 12, CRC_IN_STALL, "stall_single_crc_during");
    run_stalled_jobs('{40}, 0, 12, CRC_AFTER_LAST, "stall_single_crc_after");
    run_stalled_jobs('{1056}, 0, 12, CRC_AT_CLOSE, "stall_first_crc_before");
    run_stalled_jobs('{1056}, 0, 12, CRC_IN_STALL, "stall_first_crc_during");
    run_stalled_jobs('{1056}, 0, 12, CRC_AFTER_LAST, "stall_first_crc_after");
    run_stalled_jobs('{1056}, 8, 12, CRC_AT_CLOSE, "stall_middle_crc_before");
    run_stalled_jobs('{1056}, 8, 12, CRC_IN_STALL, "stall_middle_crc_during");
    run_stalled_jobs('{1056}, 8, 12, CRC_AFTER_LAST, "stall_middle_crc_after");

    // Last beat held while the next job waits in the other buffer
    run_stalled_jobs('{1056, 520}, -1, 300, CRC_AT_CLOSE, "stall_last_next_waiting");
    run_stalled_jobs('{40, 1056}, -1, 300, CRC_IN_STALL, "stall_single_next_waiting");

    // Random ready and second-pass reads, jobs overlapped
    ready_percent = 70;
    crc_traffic = 1'b1;
    k_list = '{40, 48, 64, 104, 512, 528, 1008, 1056, 1504, 2048, 3136, 6144, 1120, 40};
    foreach (k_list[index]) begin
      run_job(k_list[index], 1'b0, index % 3, 1'b0, 2);
    end
    run_job(2048, 1'b1, 0, 1'b0, 0);
    run_job(96, 1'b0, 1, 1'b0, 0);
    count = 0;
    while (count < 12) begin
      automatic int k = $urandom_range(40, 6144);
      if (k <= 512) k = k - k % 8;
      else if (k <= 1024) k = k - k % 16;
      else if (k <= 2048) k = k - k % 32;
      else k = k - k % 64;
      if (k >= 40) begin
        run_job(k, ($urandom_range(9) == 0), 0, 1'b0, 1);
        count++;
      end
    end
    ready_percent = 20;
    run_job(6144, 1'b0, 0, 1'b0, 0);
    run_job(1056, 1'b0, 0, 1'b0, 0);
    wait_jobs_done();
    crc_traffic = 1'b0;
    repeat (2) @(negedge clk);
    check(crc_reads_checked > 100 && crc_read_errors == 0, $sformatf(
          "second_pass_reads_%0d_checked", crc_reads_checked));

    // Reset in the middle of an output packet
    ready_percent = 0;
    run_job(6144, 1'b0, 0, 1'b0, 0);
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check(hard_tvalid === 1'b0 && ext_buf_state[0] == HD_FREE && ext_buf_state[1] == HD_FREE,
          "reset_mid_packet");
    job_queue.delete();
    jobs_closed = 0;
    jobs_finished = 0;
    beat_index = 0;
    job_errors = 0;
    next_buffer = 0;
    for (int buffer = 0; buffer < NUM_HD_BUFS; buffer++) crc_due[buffer] = -1;
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
    ready_percent = 80;
    run_job(520, 1'b0, 0, 1'b0, 0);
    run_job(6144, 1'b0, 2, 1'b0, 0);
    wait_jobs_done();

    $display("%0d passed, %0d failed", pass_count, fail_count);
    $finish;
  end

endmodule
