// APB register file, job ring, completion FIFO, abort resolution and statistics.

module htd_regs
  import htd_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // APB4 SLAVE
  input  logic                          apb_psel,
  input  logic                          apb_penable,
  input  logic                          apb_pwrite,
  input  logic [APB_ADDR_WIDTH-1:0]     apb_paddr,
  input  logic [APB_DATA_WIDTH-1:0]     apb_pwdata,
  input  logic [APB_DATA_WIDTH/8-1:0]   apb_pstrb,
  input  logic [2:0]                    apb_pprot,
  output logic                          apb_pready,
  output logic [APB_DATA_WIDTH-1:0]     apb_prdata,
  output logic                          apb_pslverr,
  output logic                          irq,

  // JOB RING
  output desc_t [QUEUE_DEPTH-1:0]       regs_slot_desc,
  output logic  [QUEUE_DEPTH-1:0]       regs_slot_done,
  output logic  [QUEUE_DEPTH-1:0]       regs_slot_abort,
  output qptr_t                         regs_q_head,
  output qptr_t                         regs_q_tail,

  // FINISH EVENTS
  input  logic                          loader_regs_finish_valid,
  input  finish_t                       loader_regs_finish,
  input  logic                          ctrl_regs_finish_valid,
  input  finish_t                       ctrl_regs_finish,
  input  logic                          output_regs_finish_valid,
  input  finish_t                       output_regs_finish,
  input  logic                          ctrl_regs_decide_valid,
  input  slot_t                         ctrl_regs_decide_slot,

  // LOADER EVENTS
  input  logic                          loader_regs_reserve_valid,
  input  tag_t                          loader_regs_reserve_tag,
  input  logic                          loader_regs_reserve_clear,
  input  logic                          loader_regs_unknown_packet,

  // STATISTICS
  input  logic                          siso_regs_busy,
  input  logic                          ctrl_regs_half_done
);

endmodule
