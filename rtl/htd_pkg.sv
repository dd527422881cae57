// Build constants, field widths and the structs passed between units.

`ifndef HTD_NUM_SISO
`define HTD_NUM_SISO 16
`endif
`ifndef HTD_WINDOW_LEN
`define HTD_WINDOW_LEN 32
`endif
`ifndef HTD_LLR_WIDTH
`define HTD_LLR_WIDTH 6
`endif

package htd_pkg;

  // BUILD PARAMETERS
  localparam int unsigned NUM_SISO = `HTD_NUM_SISO;  // 4, 8 or 16
  localparam int unsigned WINDOW_LEN = `HTD_WINDOW_LEN;  // trellis steps, 16, 32 or 64
  localparam int unsigned LLR_WIDTH = `HTD_LLR_WIDTH;  // 5 to 8

  // CODE LIMITS
  localparam int unsigned K_MIN = 40;
  localparam int unsigned K_MAX = 6144;
  localparam int unsigned K_WIDTH = 13;
  localparam int unsigned TAG_WIDTH = 8;
  localparam int unsigned CRC_WIDTH = 24;
  localparam int unsigned ITER_WIDTH = 3;  // iterations minus one
  localparam int unsigned HALF_WIDTH = 5;  // 1 to 16 half-iterations
  localparam int unsigned NUM_STATES = 8;
  localparam int unsigned TAIL_LLRS = 12;  // 3 pairs per code

  // LTE BLOCK SIZES
  // Four ranges, each a multiple of its own step: 40 to 512 in steps of 8, 528 to 1024 in steps of
  // 16, 1056 to 2048 in steps of 32 and 2112 to 6144 in steps of 64.
  localparam int unsigned K_RANGES = 4;

  function automatic int unsigned k_range_first(int unsigned range);
    case (range)
      0: return K_MIN;
      1: return 528;
      2: return 1056;
      default: return 2112;
    endcase
  endfunction

  function automatic int unsigned k_range_last(int unsigned range);
    case (range)
      0: return 512;
      1: return 1024;
      2: return 2048;
      default: return K_MAX;
    endcase
  endfunction

  function automatic int unsigned k_range_step_log2(int unsigned range);
    return 3 + range;
  endfunction

  // QUEUE
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned SLOT_WIDTH = 4;
  localparam int unsigned QPTR_WIDTH = SLOT_WIDTH + 1;  // with wrap bit

  // STREAMS
  localparam int unsigned LLRS_PER_BEAT = 32;
  localparam int unsigned IN_DATA_WIDTH = LLRS_PER_BEAT * LLR_WIDTH;
  localparam int unsigned IN_USER_WIDTH = TAG_WIDTH + 1;  // {sop, tag}
  localparam int unsigned OUT_DATA_WIDTH = 64;
  localparam int unsigned OUT_USER_WIDTH = TAG_WIDTH + 1;  // {sop, tag}

  // APB
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  // LANE GEOMETRY
  localparam int unsigned LANE_WIDTH = $clog2(NUM_SISO);
  localparam int unsigned LOG2P_WIDTH = 3;  // log2 of P, 0 to 4
  localparam int unsigned SEG_MAX = K_MAX / NUM_SISO;  // largest segment M
  localparam int unsigned ROWS_MAX = SEG_MAX / 2;  // largest bank depth L
  localparam int unsigned ROW_WIDTH = $clog2(ROWS_MAX);
  localparam int unsigned STEP_WIDTH = ROW_WIDTH;  // radix-4 step index in a lane
  localparam int unsigned WIN_STEPS = WINDOW_LEN / 2;  // radix-4 steps per window
  localparam int unsigned WIN_STEP_WIDTH = $clog2(WIN_STEPS);
  localparam int unsigned WIN_MAX = (SEG_MAX + WINDOW_LEN - 1) / WINDOW_LEN;
  localparam int unsigned WIN_WIDTH = $clog2(WIN_MAX + 1);
  localparam int unsigned ACQ_LEN = 8;  // trellis steps of a backward acquisition
  localparam int unsigned ACQ_STEPS = ACQ_LEN / 2;  // radix-4 steps of a backward acquisition

  // CHANNEL BUFFER
  localparam int unsigned CH_PAIRS_PER_ROW = 16;
  localparam int unsigned CH_ROW_DATA_WIDTH = 2 * CH_PAIRS_PER_ROW * LLR_WIDTH;
  localparam int unsigned CH_ROWS_PER_PLANE = (ROWS_MAX + CH_PAIRS_PER_ROW - 1) / CH_PAIRS_PER_ROW;
  localparam int unsigned CH_ROWS = 3 * CH_ROWS_PER_PLANE;
  localparam int unsigned CH_ADDR_WIDTH = $clog2(CH_ROWS);

  // HARD-DECISION BUFFER
  localparam int unsigned HD_ROWS_PER_WORD = 32;
  localparam int unsigned HD_WORDS = (ROWS_MAX + HD_ROWS_PER_WORD - 1) / HD_ROWS_PER_WORD;
  localparam int unsigned HD_ADDR_WIDTH = (HD_WORDS > 1) ? $clog2(HD_WORDS) : 1;
  localparam int unsigned HD_WORD_WIDTH = HD_ROWS_PER_WORD * NUM_SISO;
  localparam int unsigned NUM_HD_BUFS = 2;

  // WRITE-BACK ROUTING STORE
  localparam int unsigned ROUTE_DEPTH = 4 * WIN_STEPS;
  localparam int unsigned ROUTE_ADDR_WIDTH = $clog2(ROUTE_DEPTH);

  // PIPELINE CONTRACT
  localparam int unsigned READ_LATENCY = 3;  // AGU issue to SISO input

  // NUMERICS
  localparam int unsigned EXT_WIDTH = 8;
  localparam int unsigned METRIC_WIDTH = LLR_WIDTH + 4;
  localparam int unsigned LAMBDA_WIDTH = METRIC_WIDTH + 2;
  localparam int signed CHAN_MAX = 2 ** (LLR_WIDTH - 1) - 1;
  localparam int signed APRI_SUM_MAX = 2 ** LLR_WIDTH - 1;
  localparam int signed EXT_MAX = 2 ** (EXT_WIDTH - 1) - 1;
  localparam int signed DELTA = APRI_SUM_MAX + CHAN_MAX;
  localparam int signed IMPOSSIBLE = 2 ** (METRIC_WIDTH - 1) - 1 - 4 * DELTA;

  // SCALAR TYPES
  typedef logic [TAG_WIDTH-1:0] tag_t;
  typedef logic [K_WIDTH-1:0] blk_len_t;
  typedef logic [CRC_WIDTH-1:0] crc_t;
  typedef logic [SLOT_WIDTH-1:0] slot_t;
  typedef logic [QPTR_WIDTH-1:0] qptr_t;
  typedef logic [HALF_WIDTH-1:0] half_count_t;
  typedef logic [LANE_WIDTH-1:0] lane_t;
  typedef logic [LOG2P_WIDTH-1:0] log2p_t;
  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic [STEP_WIDTH-1:0] step_t;
  typedef logic [WIN_WIDTH-1:0] win_t;
  typedef logic [HD_ADDR_WIDTH-1:0] hd_addr_t;
  typedef logic signed [LLR_WIDTH-1:0] llr_t;
  typedef logic signed [EXT_WIDTH-1:0] ext_t;
  typedef logic [METRIC_WIDTH-1:0] metric_t;
  typedef logic signed [LAMBDA_WIDTH-1:0] lambda_t;
  typedef logic side_t;
  typedef logic hd_buf_t;

  // JOB STATUS
  typedef enum logic [1:0] {
    STATUS_OK          = 2'd0,
    STATUS_REJECTED    = 2'd1,
    STATUS_INPUT_ERROR = 2'd2,
    STATUS_ABORTED     = 2'd3
  } job_status_e;

  typedef enum logic [1:0] {
    STOP_NONE  = 2'd0,
    STOP_LIMIT = 2'd1,
    STOP_CRC   = 2'd2,
    STOP_AGREE = 2'd3
  } stop_reason_e;

  // DESCRIPTOR
  typedef struct packed {
    tag_t                  tag;
    blk_len_t              k;
    blk_len_t              f1;
    blk_len_t              f2;
    crc_t                  crc_poly;       // x^24 implied
    logic [ITER_WIDTH-1:0] iter_m1;
    logic                  stop_crc_en;
    logic                  stop_agree_en;
    logic                  scale_off;
  } desc_t;

  // COMPLETION AND FINISH EVENTS
  typedef struct packed {
    tag_t         tag;
    job_status_e  status;
    half_count_t  halves;
    logic         crc_pass;
    stop_reason_e stop;
  } completion_t;

  typedef struct packed {
    slot_t        slot;
    job_status_e  status;
    half_count_t  halves;
    logic         crc_pass;
    stop_reason_e stop;
  } finish_t;

  // Events of the loader to the job ring, decided in one cycle and applied by the ring in the next
  typedef struct packed {
    logic    finish_valid;
    finish_t finish;
    logic    finish_queued;  // the finished job had placed no beat
    logic    reserve_valid;
    tag_t    reserve_tag;  // tag of the finished job, also when reserve_valid is low
    logic    free_valid;
    tag_t    free_tag;
    logic    free_all;
    logic    unknown_packet;
  } load_event_t;

  // PER-JOB CONFIGURATION, FIXED AT JOB SETUP
  typedef struct packed {
    slot_t    slot;
    desc_t    desc;
    log2p_t   log2p;
    blk_len_t seg_len;    // M = K / P
    step_t    last_step;  // L - 1, radix-4 steps per lane minus one
    side_t    side;
    hd_buf_t  hd_buf;
  } job_cfg_t;

  // Geometry of a job, computed once at push
  typedef struct packed {
    log2p_t   log2p;
    blk_len_t seg_len;    // M = K / P
    step_t    last_step;  // L - 1, radix-4 steps per lane minus one
  } geom_t;

  // Slot read by the controller
  typedef struct packed {
    desc_t desc;
    geom_t geom;
  } slot_entry_t;

  // Slot read by the loader
  typedef struct packed {
    tag_t     tag;
    log2p_t   log2p;
    blk_len_t seg_len;
  } load_entry_t;

  // PER-HALF CONFIGURATION
  typedef struct packed {
    half_count_t half;           // 0-based half index in the job
    logic        interleaved;    // code 2 in QPP order
    logic        first_half;     // half 0: a priori zero, systematic from the channel buffer
    logic        first_of_code;  // halves 0 and 1: all-equal boundary metrics
    logic        nii_sel;        // bank of the double-buffered window-0 metrics
  } half_cfg_t;

  // JOB RECORD OF A HARD-DECISION BUFFER
  typedef struct packed {
    slot_t        slot;
    tag_t         tag;
    blk_len_t     k;
    log2p_t       log2p;
    blk_len_t     seg_len;
    crc_t         crc_poly;
    half_count_t  halves;
    stop_reason_e stop;
    logic         last_interleaved;
    logic         aborted;
  } job_rec_t;

  typedef enum logic [1:0] {
    HD_FREE   = 2'd0,
    HD_DECODE = 2'd1,
    HD_OUTPUT = 2'd2
  } hd_state_e;

  // AGU ISSUE, ONE RADIX-4 STEP OF EVERY LANE
  typedef struct packed {
    logic                                valid;
    logic                                last;
    step_t                               step;
    row_t                                row_even;
    row_t                                row_odd;
    logic [NUM_SISO-1:0][LANE_WIDTH-1:0] bank_even;  // bank read by each lane
    logic [NUM_SISO-1:0][LANE_WIDTH-1:0] bank_odd;
  } agu_issue_t;

  // EXTRINSIC RAM ENTRY OF ONE POSITION
  typedef struct packed {
    llr_t sys;
    ext_t ext;
    logic hard;
  } ext_entry_t;

  localparam int unsigned EXT_ENTRY_WIDTH = $bits(ext_entry_t);

  typedef ext_entry_t [NUM_SISO-1:0] ext_row_t;

  // CHANNEL PAIR OF ONE LANE AND STEP
  typedef struct packed {
    llr_t sys_even;
    llr_t sys_odd;
    llr_t par_even;
    llr_t par_odd;
  } chan_pair_t;

  // SISO OUTPUT OF ONE LANE AND STEP
  typedef struct packed {
    ext_entry_t even;
    ext_entry_t odd;
    logic       old_hard_even;
    logic       old_hard_odd;
  } siso_lane_out_t;

  typedef struct packed {
    logic                          valid;
    logic                          last;
    step_t                         step;
    logic                          win_end;  // last output of a window
    siso_lane_out_t [NUM_SISO-1:0] lane;
  } siso_out_t;

  // WRITE-BACK REQUEST TO THE EXTRINSIC MEMORY
  typedef struct packed {
    logic     valid;
    logic     last;
    row_t     row_even;
    row_t     row_odd;
    ext_row_t data_even;
    ext_row_t data_odd;
  } ext_write_t;

  // READ DATA FROM THE NETWORK TO THE SISOS
  typedef struct packed {
    ext_entry_t even;
    ext_entry_t odd;
  } ext_pair_t;

  typedef struct packed {
    logic                     valid;
    logic                     last;
    step_t                    step;
    ext_pair_t [NUM_SISO-1:0] lane;
  } lane_read_t;

  // PARALLELISM RULE
  // Largest P = 2^n not above NUM_SISO with K/P even and K/P at least 32.
  function automatic log2p_t select_log2p(blk_len_t k);
    log2p_t best;
    best = '0;
    for (int unsigned n = 1; n <= LANE_WIDTH; n++) begin
      if ((k[n] == 1'b0) && ((k & blk_len_t'((1 << n) - 1)) == '0) && (k >= blk_len_t'(32 << n))) begin
        best = log2p_t'(n);
      end
    end
    return best;
  endfunction

  function automatic geom_t job_geometry(blk_len_t k);
    geom_t geom;
    geom.log2p = select_log2p(k);
    geom.seg_len = k >> geom.log2p;
    geom.last_step = step_t'((geom.seg_len >> 1) - 1'b1);
    return geom;
  endfunction

endpackage
