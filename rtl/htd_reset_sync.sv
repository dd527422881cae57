// Asynchronous assertion, synchronous release of the active-low reset.

module htd_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  // verilator lint_off SYNCASYNCNET
  // The last stage drives the asynchronous resets of the design by intent.
  logic [STAGES-1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[STAGES-1];

endmodule
