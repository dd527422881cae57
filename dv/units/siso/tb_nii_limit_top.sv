// Normalize-and-limit function of the boundary metric store on its own.

module tb_nii_limit_top
  import htd_pkg::*;
  import htd_siso_pkg::*;
(
    input  metric_vec_t metrics,
    output metric_vec_t stored
);

  metric_t minimum;

  assign minimum = min_metric(metrics);

  for (genvar state = 0; state < NUM_STATES; state++) begin : g_state
    assign stored[state] = nii_limit(metrics[state], minimum);
  end

endmodule
