// Field layouts of the APB registers.

package htd_regs_pkg;

  import htd_pkg::*;

  // FIELD WIDTHS
  localparam int unsigned NUM_STICKY = 4;
  localparam int unsigned CONFIG_NUM_SISO_WIDTH = 5;
  localparam int unsigned CONFIG_WINDOW_LEN_WIDTH = 8;
  localparam int unsigned CONFIG_LLR_WIDTH_WIDTH = 4;
  localparam int unsigned CONFIG_SLOTS_WIDTH = 5;
  localparam int unsigned LEVEL_SLOTS_WIDTH = 5;
  localparam int unsigned LEVEL_COMPLETIONS_WIDTH = 5;

  // FIELD POSITIONS
  localparam int unsigned CONFIG_WINDOW_LEN_SHIFT = 8;
  localparam int unsigned CONFIG_LLR_WIDTH_SHIFT = 16;
  localparam int unsigned CONFIG_SLOTS_SHIFT = 24;
  localparam int unsigned STATUS_COMP_AVAILABLE_SHIFT = 8;
  localparam int unsigned DESC_F_F2_SHIFT = 16;
  localparam int unsigned DESC_PUSH_STOP_CRC_EN_SHIFT = 12;
  localparam int unsigned DESC_PUSH_SCALE_OFF_SHIFT = 14;
  localparam int unsigned LEVEL_COMPLETIONS_SHIFT = 8;

  // RESERVED BITS ABOVE A ONE-BIT FIELD
  localparam int unsigned STATUS_RESERVED_TOP_WIDTH =
      APB_DATA_WIDTH - STATUS_COMP_AVAILABLE_SHIFT - 1;
  localparam int unsigned DESC_PUSH_RESERVED_TOP_WIDTH =
      APB_DATA_WIDTH - DESC_PUSH_SCALE_OFF_SHIFT - 1;
  localparam int unsigned STAT_CLEAR_RESERVED_TOP_WIDTH = APB_DATA_WIDTH - 1;

  // CONFIG
  typedef struct packed {
    logic [APB_DATA_WIDTH-CONFIG_SLOTS_SHIFT-CONFIG_SLOTS_WIDTH-1:0] reserved_top;
    logic [CONFIG_SLOTS_WIDTH-1:0] slots;
    logic [CONFIG_SLOTS_SHIFT-CONFIG_LLR_WIDTH_SHIFT-CONFIG_LLR_WIDTH_WIDTH-1:0] reserved_middle;
    logic [CONFIG_LLR_WIDTH_WIDTH-1:0] llr_width;
    logic [CONFIG_WINDOW_LEN_WIDTH-1:0] window_len;
    logic [CONFIG_WINDOW_LEN_SHIFT-CONFIG_NUM_SISO_WIDTH-1:0] reserved_low;
    logic [CONFIG_NUM_SISO_WIDTH-1:0] num_siso;
  } config_reg_t;

  // STATUS AND IRQ_ENABLE
  typedef struct packed {
    logic [STATUS_RESERVED_TOP_WIDTH-1:0] reserved_top;
    logic comp_available;
    logic [STATUS_COMP_AVAILABLE_SHIFT-NUM_STICKY-1:0] reserved_low;
    logic [NUM_STICKY-1:0] sticky;
  } status_reg_t;

  // DESCRIPTOR STAGING
  typedef struct packed {
    logic [APB_DATA_WIDTH-K_WIDTH-1:0] reserved_top;
    blk_len_t k;
  } desc_k_reg_t;

  typedef struct packed {
    logic [APB_DATA_WIDTH-DESC_F_F2_SHIFT-K_WIDTH-1:0] reserved_top;
    blk_len_t f2;
    logic [DESC_F_F2_SHIFT-K_WIDTH-1:0] reserved_low;
    blk_len_t f1;
  } desc_f_reg_t;

  typedef struct packed {
    logic [APB_DATA_WIDTH-CRC_WIDTH-1:0] reserved_top;
    crc_t poly;
  } desc_crc_reg_t;

  // COMMANDS
  typedef struct packed {
    logic [DESC_PUSH_RESERVED_TOP_WIDTH-1:0] reserved_top;
    logic scale_off;
    logic stop_agree_en;
    logic stop_crc_en;
    logic [DESC_PUSH_STOP_CRC_EN_SHIFT-TAG_WIDTH-ITER_WIDTH-1:0] reserved_low;
    logic [ITER_WIDTH-1:0] iter_m1;
    tag_t tag;
  } desc_push_reg_t;

  typedef struct packed {
    logic [APB_DATA_WIDTH-TAG_WIDTH-1:0] reserved_top;
    tag_t tag;
  } abort_reg_t;

  typedef struct packed {
    logic [STAT_CLEAR_RESERVED_TOP_WIDTH-1:0] reserved_top;
    logic all;
  } stat_clear_reg_t;

  // LEVEL
  typedef struct packed {
    logic [APB_DATA_WIDTH-LEVEL_COMPLETIONS_SHIFT-LEVEL_COMPLETIONS_WIDTH-1:0] reserved_top;
    logic [LEVEL_COMPLETIONS_WIDTH-1:0] completions;
    logic [LEVEL_COMPLETIONS_SHIFT-LEVEL_SLOTS_WIDTH-1:0] reserved_low;
    logic [LEVEL_SLOTS_WIDTH-1:0] slots;
  } level_reg_t;

  // COMPLETION
  localparam int unsigned COMPLETION_FIELDS_WIDTH = $bits(completion_t);

  typedef struct packed {
    logic [APB_DATA_WIDTH-COMPLETION_FIELDS_WIDTH-1:0] reserved_top;
    stop_reason_e stop;
    logic crc_pass;
    half_count_t halves;
    job_status_e status;
    tag_t tag;
  } completion_reg_t;

endpackage
