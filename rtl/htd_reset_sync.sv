// Asynchronous assertion, synchronous release of the active-low reset, and the port in-service flags.

module htd_reset_sync #(
    parameter int unsigned STAGES = 2,
    parameter int unsigned NUM_PORTS = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 rst_n_sync,
    output logic [NUM_PORTS-1:0] in_service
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

  // IN-SERVICE FLAGS
  // The port readies come from these flags and not from the reset net, so no
  // data path starts at the last stage. A flag is set from the stage before the
  // last, at the edge that releases the internal reset, so its port serves in
  // the first cycle after the release. The enable keeps a flag from merging
  // with the last stage in synthesis, and keep stops the flags of different
  // ports from merging with each other.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic in_service_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_service_q <= 1'b0;
      end else if (sync_q[STAGES-2]) begin
        in_service_q <= 1'b1;
      end
    end

    assign in_service[p] = in_service_q;
  end

endmodule
