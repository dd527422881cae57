// Reports every extrinsic write-back request to the testbench.

module htd_tb_ext_monitor
  import htd_pkg::*;
(
    input logic       clk,
    input logic       ctrl_dp_flush,
    input ext_write_t perm_ext_wr
);

  import "DPI-C" function void htd_tb_ext_lane(
    input int lane,
    input int sys_even,
    input int ext_even,
    input int hard_even,
    input int sys_odd,
    input int ext_odd,
    input int hard_odd
  );
  import "DPI-C" function void htd_tb_ext_write(
    input int row_even,
    input int row_odd,
    input int last
  );

  // Lanes first, then the row write that commits them. A request in a flush
  // cycle is dropped by the memory, so it is not reported.
  always_ff @(posedge clk) begin
    if (perm_ext_wr.valid && !ctrl_dp_flush) begin
      for (int lane = 0; lane < NUM_SISO; lane++) begin
        htd_tb_ext_lane(
            lane, int'(unsigned'(perm_ext_wr.data_even[lane].sys)),
            int'(unsigned'(perm_ext_wr.data_even[lane].ext)),
            int'(perm_ext_wr.data_even[lane].hard), int'(unsigned'(perm_ext_wr.data_odd[lane].sys)),
            int'(unsigned'(perm_ext_wr.data_odd[lane].ext)), int'(perm_ext_wr.data_odd[lane].hard));
      end
      htd_tb_ext_write(int'(perm_ext_wr.row_even), int'(perm_ext_wr.row_odd),
                       int'(perm_ext_wr.last));
    end
  end

endmodule
