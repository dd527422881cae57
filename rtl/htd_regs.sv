// APB register file, completion FIFO, interrupt and statistics around the job ring.

module htd_regs
  import htd_pkg::*;
  import htd_regs_pkg::*;
#(
    localparam int unsigned NUM_TAGS = 2 ** TAG_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic reset_regs_in_service,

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
    output logic                        irq,

    // JOB RING
    output tag_t        [QUEUE_DEPTH-1:0] ring_loader_slot_tag,
    output logic        [QUEUE_DEPTH-1:0] ring_loader_slot_done,
    output logic        [QUEUE_DEPTH-1:0] ring_slot_abort,
    output logic        [   NUM_TAGS-1:0] ring_loader_reserved,
    output qptr_t                         ring_loader_tail,
    input  slot_t                         loader_ring_read_slot,
    output load_entry_t                   ring_loader_cur,
    output load_entry_t                   ring_loader_next,
    input  slot_t                         loader_ring_job_slot,
    output slot_entry_t                   ring_ctrl_next,

    // FINISH EVENTS
    input load_event_t loader_ring_event,
    input logic        ctrl_ring_finish_valid,
    input finish_t     ctrl_ring_finish,
    input logic        output_ring_finish_valid,
    input finish_t     output_ring_finish,
    input logic        ctrl_ring_decide_valid,
    input slot_t       ctrl_ring_decide_slot,

    // STATISTICS
    input logic siso_regs_busy,
    input logic ctrl_regs_half_done
);

  // REGISTER MAP
  localparam int unsigned WORD_ADDR_WIDTH = APB_ADDR_WIDTH - 2;
  localparam int unsigned STRB_WIDTH = APB_DATA_WIDTH / 8;
  localparam logic [APB_DATA_WIDTH-1:0] ID_VALUE = 32'h4854_4443;
  localparam int unsigned COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned NUM_STATS = 8;
  localparam int unsigned STAT_WIDTH = 32;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG,
    REG_STATUS,
    REG_IRQ_ENABLE,
    REG_DESC_K,
    REG_DESC_F,
    REG_DESC_CRC,
    REG_DESC_PUSH,
    REG_LEVEL,
    REG_COMPLETION,
    REG_ABORT,
    REG_STAT,
    REG_STAT_CLEAR
  } reg_e;

  // Sticky STATUS bits
  typedef enum logic [1:0] {
    STICKY_SLOT_FULL      = 2'd0,
    STICKY_COMP_EMPTY     = 2'd1,
    STICKY_UNKNOWN_PACKET = 2'd2,
    STICKY_ABORT_NO_MATCH = 2'd3
  } sticky_e;

  // Statistics counters from 0x040
  typedef enum logic [2:0] {
    STAT_JOBS_OK          = 3'd0,
    STAT_JOBS_REJECTED    = 3'd1,
    STAT_JOBS_ABORTED     = 3'd2,
    STAT_JOBS_INPUT_ERROR = 3'd3,
    STAT_CRC_PASS         = 3'd4,
    STAT_HALVES           = 3'd5,
    STAT_SISO_BUSY        = 3'd6,
    STAT_CYCLES           = 3'd7
  } stat_e;

  localparam int unsigned COMPLETION_WIDTH = $bits(completion_t);

  // Byte strobe merge
  function automatic logic [APB_DATA_WIDTH-1:0] strobe_merge(logic [APB_DATA_WIDTH-1:0] current,
                                                             logic [APB_DATA_WIDTH-1:0] wdata,
                                                             logic [STRB_WIDTH-1:0] strb);
    logic [APB_DATA_WIDTH-1:0] merged;
    for (int unsigned b = 0; b < STRB_WIDTH; b++) begin
      merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  // STATE
  logic [NUM_STICKY-1:0] sticky_q;
  logic [NUM_STICKY-1:0] irq_enable_sticky_q;
  logic irq_enable_available_q;
  logic irq_q;
  blk_len_t desc_k_q;
  blk_len_t desc_f1_q;
  blk_len_t desc_f2_q;
  crc_t desc_crc_q;
  logic [NUM_STATS-1:0][STAT_WIDTH-1:0] stat_q;

  // APB DECODE
  logic apb_access;
  logic apb_write;
  logic apb_read;
  logic apb_full_strobe;
  logic apb_error;
  reg_e apb_reg;
  reg_e apb_reg_q;
  stat_e apb_stat;
  stat_e apb_stat_q;
  logic [WORD_ADDR_WIDTH-1:0] apb_word;

  assign apb_access = apb_psel && apb_penable;
  assign apb_write = apb_access && apb_pwrite;
  assign apb_read = apb_access && !apb_pwrite;
  assign apb_full_strobe = &apb_pstrb;
  assign apb_word = apb_paddr[APB_ADDR_WIDTH-1:2];
  assign apb_stat = stat_e'(apb_word[2:0]);

  // The decode is registered in the setup phase, while the address is already stable, so the
  // access phase only selects and the read path from the address stays within the cycle. The flops
  // have no reset because a setup phase may fall in the last reset cycle and the access in the
  // first cycle after it.
  always_ff @(posedge clk) begin
    if (apb_psel && !apb_penable) begin
      apb_reg_q  <= apb_reg;
      apb_stat_q <= apb_stat;
    end
  end

  always_comb begin
    unique case (apb_word)
      WORD_ADDR_WIDTH'(12'h000 >> 2): apb_reg = REG_ID;
      WORD_ADDR_WIDTH'(12'h004 >> 2): apb_reg = REG_CONFIG;
      WORD_ADDR_WIDTH'(12'h008 >> 2): apb_reg = REG_STATUS;
      WORD_ADDR_WIDTH'(12'h00C >> 2): apb_reg = REG_IRQ_ENABLE;
      WORD_ADDR_WIDTH'(12'h010 >> 2): apb_reg = REG_DESC_K;
      WORD_ADDR_WIDTH'(12'h014 >> 2): apb_reg = REG_DESC_F;
      WORD_ADDR_WIDTH'(12'h018 >> 2): apb_reg = REG_DESC_CRC;
      WORD_ADDR_WIDTH'(12'h01C >> 2): apb_reg = REG_DESC_PUSH;
      WORD_ADDR_WIDTH'(12'h020 >> 2): apb_reg = REG_LEVEL;
      WORD_ADDR_WIDTH'(12'h024 >> 2): apb_reg = REG_COMPLETION;
      WORD_ADDR_WIDTH'(12'h028 >> 2): apb_reg = REG_ABORT;
      WORD_ADDR_WIDTH'(12'h040 >> 2): apb_reg = REG_STAT;
      WORD_ADDR_WIDTH'(12'h044 >> 2): apb_reg = REG_STAT;
      WORD_ADDR_WIDTH'(12'h048 >> 2): apb_reg = REG_STAT;
      WORD_ADDR_WIDTH'(12'h04C >> 2): apb_reg = REG_STAT;
      WORD_ADDR_WIDTH'(12'h050 >> 2): apb_reg = REG_STAT;
      WORD_ADDR_WIDTH'(12'h054 >> 2): apb_reg = REG_STAT;
      WORD_ADDR_WIDTH'(12'h058 >> 2): apb_reg = REG_STAT;
      WORD_ADDR_WIDTH'(12'h05C >> 2): apb_reg = REG_STAT;
      WORD_ADDR_WIDTH'(12'h060 >> 2): apb_reg = REG_STAT_CLEAR;
      default: apb_reg = REG_NONE;
    endcase
  end

  // WRITE DATA FIELDS
  // verilator lint_off UNUSEDSIGNAL
  // Reserved bits of a written word are ignored.
  desc_push_reg_t push_word;
  abort_reg_t abort_word;
  stat_clear_reg_t stat_clear_word;
  status_reg_t status_write_word;
  // verilator lint_on UNUSEDSIGNAL

  assign push_word = apb_pwdata;
  assign abort_word = apb_pwdata;
  assign stat_clear_word = apb_pwdata;
  assign status_write_word = apb_pwdata;

  // COMPLETION FIFO
  logic comp_push_valid;
  logic comp_push_ready;
  completion_t comp_push_data;
  logic comp_pop_valid;
  logic comp_pop_ready;
  completion_t comp_pop_data;
  logic [COUNT_WIDTH-1:0] comp_count;

  htd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(COMPLETION_WIDTH)
  ) u_comp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(comp_push_valid),
      .push_ready(comp_push_ready),
      .push_data (comp_push_data),
      .pop_valid (comp_pop_valid),
      .pop_ready (comp_pop_ready),
      .pop_data  (comp_pop_data),
      .count     (comp_count)
  );

  // COMMANDS
  logic ring_full;
  logic push_request;
  logic push_fire;
  logic abort_fire;
  logic abort_match;
  logic retire_fire;
  logic completion_read;
  logic stat_clear;

  assign push_request = apb_write && (apb_reg_q == REG_DESC_PUSH) && apb_full_strobe;
  assign push_fire = push_request && !ring_full;
  assign abort_fire = apb_write && (apb_reg_q == REG_ABORT) && apb_full_strobe;
  assign retire_fire = comp_push_valid && comp_push_ready;
  assign completion_read = apb_read && (apb_reg_q == REG_COMPLETION);
  assign comp_pop_ready = completion_read;
  assign stat_clear = apb_write && (apb_reg_q == REG_STAT_CLEAR) && apb_full_strobe
      && stat_clear_word.all;

  // ERROR RESPONSE
  always_comb begin
    apb_error = 1'b0;
    unique case (apb_reg_q)
      REG_NONE: apb_error = 1'b1;
      REG_ID, REG_CONFIG, REG_LEVEL, REG_STAT: apb_error = apb_pwrite;
      REG_COMPLETION: apb_error = apb_pwrite || !comp_pop_valid;
      REG_DESC_PUSH: apb_error = apb_pwrite && (!apb_full_strobe || ring_full);
      REG_ABORT, REG_STAT_CLEAR: apb_error = apb_pwrite && !apb_full_strobe;
      default: apb_error = 1'b0;
    endcase
  end

  // DESCRIPTOR BUILD
  desc_t push_desc;

  always_comb begin
    push_desc = '0;
    push_desc.tag = push_word.tag;
    push_desc.k = desc_k_q;
    push_desc.f1 = desc_f1_q;
    push_desc.f2 = desc_f2_q;
    push_desc.crc_poly = desc_crc_q;
    push_desc.iter_m1 = push_word.iter_m1;
    push_desc.stop_crc_en = push_word.stop_crc_en;
    push_desc.stop_agree_en = push_word.stop_agree_en;
    push_desc.scale_off = push_word.scale_off;
  end

  // JOB RING
  tag_t  abort_tag;
  qptr_t ring_used;

  assign abort_tag = abort_word.tag;

  htd_job_ring u_job_ring (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_ring_push_valid     (push_fire),
      .apb_ring_push_desc      (push_desc),
      .apb_ring_abort_valid    (abort_fire),
      .apb_ring_abort_tag      (abort_tag),
      .ring_apb_abort_match    (abort_match),
      .ring_apb_full           (ring_full),
      .ring_apb_used           (ring_used),
      .ring_comp_valid         (comp_push_valid),
      .comp_ring_ready         (comp_push_ready),
      .ring_comp_data          (comp_push_data),
      .ring_loader_slot_tag    (ring_loader_slot_tag),
      .ring_loader_slot_done   (ring_loader_slot_done),
      .ring_slot_abort         (ring_slot_abort),
      .ring_loader_reserved    (ring_loader_reserved),
      .ring_loader_tail        (ring_loader_tail),
      .loader_ring_read_slot   (loader_ring_read_slot),
      .ring_loader_cur         (ring_loader_cur),
      .ring_loader_next        (ring_loader_next),
      .loader_ring_job_slot    (loader_ring_job_slot),
      .ring_ctrl_next          (ring_ctrl_next),
      .loader_ring_event       (loader_ring_event),
      .ctrl_ring_finish_valid  (ctrl_ring_finish_valid),
      .ctrl_ring_finish        (ctrl_ring_finish),
      .output_ring_finish_valid(output_ring_finish_valid),
      .output_ring_finish      (output_ring_finish),
      .ctrl_ring_decide_valid  (ctrl_ring_decide_valid),
      .ctrl_ring_decide_slot   (ctrl_ring_decide_slot)
  );

  // STAGING AND ENABLE REGISTERS
  desc_k_reg_t desc_k_word;
  desc_f_reg_t desc_f_word;
  desc_crc_reg_t desc_crc_word;
  status_reg_t irq_enable_word;
  status_reg_t status_word;
  logic comp_available;

  assign comp_available = comp_pop_valid;

  always_comb begin
    desc_k_word = '0;
    desc_k_word.k = desc_k_q;
    desc_f_word = '0;
    desc_f_word.f1 = desc_f1_q;
    desc_f_word.f2 = desc_f2_q;
    desc_crc_word = '0;
    desc_crc_word.poly = desc_crc_q;
    irq_enable_word = '0;
    irq_enable_word.sticky = irq_enable_sticky_q;
    irq_enable_word.comp_available = irq_enable_available_q;
    status_word = '0;
    status_word.sticky = sticky_q;
    status_word.comp_available = comp_available;
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the implemented fields of a merged word are stored.
  desc_k_reg_t   desc_k_merged;
  desc_f_reg_t   desc_f_merged;
  desc_crc_reg_t desc_crc_merged;
  status_reg_t   irq_enable_merged;
  // verilator lint_on UNUSEDSIGNAL

  assign desc_k_merged = strobe_merge(desc_k_word, apb_pwdata, apb_pstrb);
  assign desc_f_merged = strobe_merge(desc_f_word, apb_pwdata, apb_pstrb);
  assign desc_crc_merged = strobe_merge(desc_crc_word, apb_pwdata, apb_pstrb);
  assign irq_enable_merged = strobe_merge(irq_enable_word, apb_pwdata, apb_pstrb);

  logic irq_enable_write;
  logic irq_enable_available_d;
  logic [NUM_STICKY-1:0] irq_enable_sticky_d;

  assign irq_enable_write = apb_write && (apb_reg_q == REG_IRQ_ENABLE);
  assign irq_enable_sticky_d = irq_enable_write ? irq_enable_merged.sticky : irq_enable_sticky_q;
  assign irq_enable_available_d = irq_enable_write ? irq_enable_merged.comp_available
      : irq_enable_available_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_k_q <= '0;
      desc_f1_q <= '0;
      desc_f2_q <= '0;
      desc_crc_q <= '0;
      irq_enable_sticky_q <= '0;
      irq_enable_available_q <= 1'b0;
    end else begin
      if (apb_write && (apb_reg_q == REG_DESC_K)) begin
        desc_k_q <= desc_k_merged.k;
      end
      if (apb_write && (apb_reg_q == REG_DESC_F)) begin
        desc_f1_q <= desc_f_merged.f1;
        desc_f2_q <= desc_f_merged.f2;
      end
      if (apb_write && (apb_reg_q == REG_DESC_CRC)) begin
        desc_crc_q <= desc_crc_merged.poly;
      end
      irq_enable_sticky_q <= irq_enable_sticky_d;
      irq_enable_available_q <= irq_enable_available_d;
    end
  end

  // STICKY STATUS
  // An event in the cycle of a W1C write sets its bit, so that it is never lost.
  logic [NUM_STICKY-1:0] sticky_set;
  logic [NUM_STICKY-1:0] sticky_clear;
  logic [NUM_STICKY-1:0] sticky_d;

  always_comb begin
    sticky_set = '0;
    sticky_set[STICKY_SLOT_FULL] = push_request && ring_full;
    sticky_set[STICKY_COMP_EMPTY] = completion_read && !comp_pop_valid;
    sticky_set[STICKY_UNKNOWN_PACKET] = loader_ring_event.unknown_packet;
    sticky_set[STICKY_ABORT_NO_MATCH] = abort_fire && !abort_match;
    sticky_clear = '0;
    if (apb_write && (apb_reg_q == REG_STATUS) && apb_pstrb[0]) begin
      sticky_clear = status_write_word.sticky;
    end
    sticky_d = (sticky_q & ~sticky_clear) | sticky_set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= '0;
    end else begin
      sticky_q <= sticky_d;
    end
  end

  // INTERRUPT
  logic [COUNT_WIDTH-1:0] comp_count_d;
  logic irq_d;

  always_comb begin
    comp_count_d = comp_count;
    if (retire_fire && !(completion_read && comp_pop_valid)) begin
      comp_count_d = comp_count + 1'b1;
    end else if (!retire_fire && completion_read && comp_pop_valid) begin
      comp_count_d = comp_count - 1'b1;
    end
    irq_d = (|(sticky_d & irq_enable_sticky_d)) || ((comp_count_d != '0) && irq_enable_available_d);
  end

  // The flop takes the next-state value, so irq follows STATUS and IRQ_ENABLE without delay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_d;
    end
  end

  // STATISTICS
  logic [NUM_STATS-1:0] stat_increment;
  job_status_e retire_status;

  assign retire_status = comp_push_data.status;

  always_comb begin
    stat_increment = '0;
    stat_increment[STAT_JOBS_OK] = retire_fire && (retire_status == STATUS_OK);
    stat_increment[STAT_JOBS_REJECTED] = retire_fire && (retire_status == STATUS_REJECTED);
    stat_increment[STAT_JOBS_ABORTED] = retire_fire && (retire_status == STATUS_ABORTED);
    stat_increment[STAT_JOBS_INPUT_ERROR] = retire_fire && (retire_status == STATUS_INPUT_ERROR);
    stat_increment[STAT_CRC_PASS] = retire_fire && (retire_status == STATUS_OK)
        && comp_push_data.crc_pass;
    stat_increment[STAT_HALVES] = ctrl_regs_half_done;
    stat_increment[STAT_SISO_BUSY] = siso_regs_busy;
    stat_increment[STAT_CYCLES] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_STATS; s++) begin
        if (stat_clear) begin
          stat_q[s] <= '0;
        end else if (stat_increment[s]) begin
          stat_q[s] <= stat_q[s] + 1'b1;
        end
      end
    end
  end

  // READ DATA
  logic [APB_DATA_WIDTH-1:0] read_word;
  config_reg_t config_word;
  level_reg_t level_word;
  completion_reg_t completion_word;

  always_comb begin
    config_word = '0;
    config_word.num_siso = CONFIG_NUM_SISO_WIDTH'(NUM_SISO);
    config_word.window_len = CONFIG_WINDOW_LEN_WIDTH'(WINDOW_LEN);
    config_word.llr_width = CONFIG_LLR_WIDTH_WIDTH'(LLR_WIDTH);
    config_word.slots = CONFIG_SLOTS_WIDTH'(QUEUE_DEPTH);
    level_word = '0;
    level_word.slots = ring_used;
    level_word.completions = comp_count;
    completion_word = '0;
    completion_word.tag = comp_pop_data.tag;
    completion_word.status = comp_pop_data.status;
    completion_word.halves = comp_pop_data.halves;
    completion_word.crc_pass = comp_pop_data.crc_pass;
    completion_word.stop = comp_pop_data.stop;
  end

  always_comb begin
    read_word = '0;
    unique case (apb_reg_q)
      REG_ID: read_word = ID_VALUE;
      REG_CONFIG: read_word = config_word;
      REG_STATUS: read_word = status_word;
      REG_IRQ_ENABLE: read_word = irq_enable_word;
      REG_DESC_K: read_word = desc_k_word;
      REG_DESC_F: read_word = desc_f_word;
      REG_DESC_CRC: read_word = desc_crc_word;
      REG_LEVEL: read_word = level_word;
      REG_COMPLETION: read_word = completion_word;
      REG_STAT: read_word = stat_q[apb_stat_q];
      default: read_word = '0;
    endcase
  end

  // APB RESPONSE
  // The in-service flag rises with the release of the internal reset, so the
  // first cycle after the release serves an access.
  assign apb_pready = reset_regs_in_service;
  assign apb_pslverr = apb_access && apb_error;
  assign apb_prdata = (apb_read && !apb_error) ? read_word : '0;
  assign irq = irq_q;

  // verilator lint_off UNUSEDSIGNAL
  // Protection attributes and the byte offset carry no meaning for this slave.
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot, apb_paddr[1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
