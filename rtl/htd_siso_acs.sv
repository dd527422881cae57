// Radix-4 add-compare-select over the eight trellis states.

module htd_siso_acs
  import htd_pkg::*;
  import htd_siso_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input  metric_vec_t metric_in,
    input  gamma_set_t  gamma,
    output metric_vec_t metric_out,
    output logic        spread_ok,   // every pairwise candidate difference within 5*DELTA
    output logic        select_ok    // exactly one candidate selected per state
);

  logic [NUM_STATES-1:0] state_spread_ok;
  logic [NUM_STATES-1:0] state_select_ok;

  for (genvar state = 0; state < NUM_STATES; state++) begin : g_state
    metric_t [NUM_CANDS-1:0] cand;
    logic le01, le02, le03, le12, le13, le23;
    logic [NUM_CANDS-1:0] select;

    // CANDIDATES
    // Candidate {u0, u1} is the path through the two steps with those inputs.
    for (genvar branch = 0; branch < NUM_CANDS; branch++) begin : g_branch
      localparam logic U0 = 1'(branch >> 1);
      localparam logic U1 = 1'(branch & 1);
      localparam state_t FWD_MIDDLE = prev_state(state_t'(state), U1);
      localparam state_t FWD_SOURCE = prev_state(FWD_MIDDLE, U0);
      localparam state_t BWD_MIDDLE = next_state(state_t'(state), U0);
      localparam state_t BWD_SOURCE = next_state(BWD_MIDDLE, U1);
      localparam state_t SOURCE = BACKWARD ? BWD_SOURCE : FWD_SOURCE;
      localparam logic [3:0] GAMMA_INDEX = BACKWARD ? gamma_index(
          state_t'(state), U0, U1
      ) : gamma_index(
          FWD_SOURCE, U0, U1
      );

      assign cand[branch] = metric_in[SOURCE] + metric_t'(gamma[GAMMA_INDEX]);
    end

    // ALL-PAIRS COMPARE
    // The lowest-numbered candidate wins a tie.
    assign le01 = metric_le(cand[0], cand[1]);
    assign le02 = metric_le(cand[0], cand[2]);
    assign le03 = metric_le(cand[0], cand[3]);
    assign le12 = metric_le(cand[1], cand[2]);
    assign le13 = metric_le(cand[1], cand[3]);
    assign le23 = metric_le(cand[2], cand[3]);

    assign select[0] = le01 && le02 && le03;
    assign select[1] = !le01 && le12 && le13;
    assign select[2] = !le02 && !le12 && le23;
    assign select[3] = !le03 && !le13 && !le23;

    always_comb begin
      metric_out[state] = '0;
      for (int unsigned branch = 0; branch < NUM_CANDS; branch++) begin
        metric_out[state] |= cand[branch] & {METRIC_WIDTH{select[branch]}};
      end
    end

    // BOUND CHECK FLAGS
    assign state_spread_ok[state] = spread_within(
        cand[0], cand[1]
    ) && spread_within(
        cand[0], cand[2]
    ) && spread_within(
        cand[0], cand[3]
    ) && spread_within(
        cand[1], cand[2]
    ) && spread_within(
        cand[1], cand[3]
    ) && spread_within(
        cand[2], cand[3]
    );
    assign state_select_ok[state] = (select != '0) && ((select & (select - 1'b1)) == '0);
  end

  assign spread_ok = &state_spread_ok;
  assign select_ok = &state_select_ok;

endmodule
