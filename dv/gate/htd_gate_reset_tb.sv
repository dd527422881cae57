// Resets the synthesized netlist from an unknown state and checks its control outputs.

`timescale 1ns / 1ps

module htd_gate_reset_tb;
  import htd_pkg::*;

  localparam int unsigned POWER_UP_CYCLES = 4;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 64;
  localparam real CLK_HALF_NS = 1.302;  // 384 MHz

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_WIDTH-1:0] apb_paddr = '0;
  logic [APB_DATA_WIDTH-1:0] apb_pwdata = '0;
  logic [APB_DATA_WIDTH/8-1:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic apb_pready;
  logic [APB_DATA_WIDTH-1:0] apb_prdata;
  logic apb_pslverr;

  logic llr_tvalid = 1'b0;
  logic llr_tready;
  logic [IN_DATA_WIDTH-1:0] llr_tdata = '0;
  logic [IN_USER_WIDTH-1:0] llr_tuser = '0;
  logic llr_tlast = 1'b0;

  logic hard_tvalid;
  logic hard_tready = 1'b1;
  logic [OUT_DATA_WIDTH-1:0] hard_tdata;
  logic [OUT_USER_WIDTH-1:0] hard_tuser;
  logic hard_tlast;

  logic irq;

  htd_turbo_decoder u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .llr_tvalid (llr_tvalid),
      .llr_tready (llr_tready),
      .llr_tdata  (llr_tdata),
      .llr_tuser  (llr_tuser),
      .llr_tlast  (llr_tlast),
      .hard_tvalid(hard_tvalid),
      .hard_tready(hard_tready),
      .hard_tdata (hard_tdata),
      .hard_tuser (hard_tuser),
      .hard_tlast (hard_tlast),
      .irq        (irq)
  );

  always #(CLK_HALF_NS) clk = ~clk;

  // CONTROL OUTPUTS
  logic [5:0] control;
  assign control = {apb_pready, apb_pslverr, llr_tready, hard_tvalid, hard_tlast, irq};

  int unsigned errors = 0;

  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 20) begin
        $display(
            "  error: %s cycle %0d: apb_pready=%b apb_pslverr=%b llr_tready=%b hard_tvalid=%b hard_tlast=%b irq=%b",
            phase, cycle, apb_pready, apb_pslverr, llr_tready, hard_tvalid, hard_tlast, irq);
      end
    end
  endtask

  initial begin
    // Power up with reset inactive for a few cycles, so every register starts unknown
    for (int unsigned cycle = 0; cycle < POWER_UP_CYCLES; cycle++) begin
      @(negedge clk);
    end
    $display(
        "  note: before reset apb_pready=%b apb_pslverr=%b llr_tready=%b hard_tvalid=%b hard_tlast=%b irq=%b",
        apb_pready, apb_pslverr, llr_tready, hard_tvalid, hard_tlast, irq);

    // Sampled at the falling edge, away from the register outputs' changes
    rst_n = 1'b0;
    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
    end
    check_known("last reset", RESET_CYCLES - 1);
    $display(
        "  note: in reset apb_pready=%b apb_pslverr=%b llr_tready=%b hard_tvalid=%b hard_tlast=%b irq=%b",
        apb_pready, apb_pslverr, llr_tready, hard_tvalid, hard_tlast, irq);

    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end

    $display(
        "  note: after reset apb_pready=%b apb_pslverr=%b llr_tready=%b hard_tvalid=%b hard_tlast=%b irq=%b",
        apb_pready, apb_pslverr, llr_tready, hard_tvalid, hard_tlast, irq);
    if (errors == 0) begin
      $display("PASS gate_reset cycles=%0d", POWER_UP_CYCLES + RESET_CYCLES + IDLE_CYCLES);
    end else begin
      $display("FAIL gate_reset errors=%0d", errors);
    end
    $finish;
  end

endmodule
