// Reports the SISO step streams around the permutation network to the testbench.

module htd_tb_siso_monitor (
    input logic clk,
    input logic ctrl_dp_flush,
    input logic issue_valid,
    input logic input_valid,
    input logic input_last,
    input logic output_valid,
    input logic output_last,
    input logic output_win_end
);

  import "DPI-C" function void htd_tb_siso_step(
    input int issue_valid,
    input int input_valid,
    input int input_last,
    input int output_valid,
    input int output_last,
    input int output_win_end,
    input int flush
  );

  always_ff @(posedge clk) begin
    if (issue_valid || input_valid || output_valid || ctrl_dp_flush) begin
      htd_tb_siso_step(int'(issue_valid), int'(input_valid), int'(input_last), int'(output_valid),
                       int'(output_last), int'(output_win_end), int'(ctrl_dp_flush));
    end
  end

endmodule
