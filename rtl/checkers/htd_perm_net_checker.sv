// Assertions on the read and write-back crossbars and the routing store.

module htd_perm_net_checker
  import htd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       ctrl_dp_flush,
    input agu_issue_t agu_issue,
    input ext_row_t   ext_perm_rd_even,
    input ext_row_t   ext_perm_rd_odd,
    input lane_read_t perm_siso_rd,
    // verilator lint_off UNUSEDSIGNAL
    // The window end is not checked here.
    input siso_out_t  siso_out,
    // verilator lint_on UNUSEDSIGNAL
    input ext_write_t perm_ext_wr,
    input logic       route_rd_valid,         // routing store read data valid
    input step_t      route_rd_step,          // step held in the entry read
    input step_t      route_rd_expected_step  // step of the write-back
);

  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset of the unit synchronously.

  localparam int unsigned DELAY = READ_LATENCY;  // also the write-back latency

  typedef logic [NUM_SISO-1:0][LANE_WIDTH-1:0] bank_vector_t;
  typedef logic [ROUTE_ADDR_WIDTH-1:0] route_addr_t;

  function automatic logic banks_distinct(bank_vector_t bank);
    logic [NUM_SISO-1:0] covered;
    covered = '0;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      covered[bank[lane]] = 1'b1;
    end
    return &covered;
  endfunction

  // READ REFERENCE
  logic [DELAY:1] issue_valid_q;
  agu_issue_t [DELAY:1] issue_q;
  ext_row_t [DELAY-1:1] row_even_q;
  ext_row_t [DELAY-1:1] row_odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= '0;
    end else if (ctrl_dp_flush) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= {issue_valid_q[DELAY-1:1], agu_issue.valid};
    end
  end

  always_ff @(posedge clk) begin
    issue_q <= {issue_q[DELAY-1:1], agu_issue};
    row_even_q[1] <= ext_perm_rd_even;
    row_odd_q[1] <= ext_perm_rd_odd;
    for (int unsigned stage = 2; stage < DELAY; stage++) begin
      row_even_q[stage] <= row_even_q[stage-1];
      row_odd_q[stage]  <= row_odd_q[stage-1];
    end
  end

  // SHADOW ROUTING
  logic [ROUTE_DEPTH-1:0] shadow_filled_q;
  step_t [ROUTE_DEPTH-1:0] shadow_step_q;
  row_t [ROUTE_DEPTH-1:0] shadow_row_even_q;
  row_t [ROUTE_DEPTH-1:0] shadow_row_odd_q;
  bank_vector_t [ROUTE_DEPTH-1:0] shadow_bank_even_q;
  bank_vector_t [ROUTE_DEPTH-1:0] shadow_bank_odd_q;
  route_addr_t issue_addr;
  route_addr_t out_addr;

  assign issue_addr = agu_issue.step[ROUTE_ADDR_WIDTH-1:0];
  assign out_addr   = siso_out.step[ROUTE_ADDR_WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_filled_q <= '0;
    end else if (agu_issue.valid) begin
      shadow_filled_q[issue_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (agu_issue.valid) begin
      shadow_step_q[issue_addr] <= agu_issue.step;
      shadow_row_even_q[issue_addr] <= agu_issue.row_even;
      shadow_row_odd_q[issue_addr] <= agu_issue.row_odd;
      shadow_bank_even_q[issue_addr] <= agu_issue.bank_even;
      shadow_bank_odd_q[issue_addr] <= agu_issue.bank_odd;
    end
  end

  // WRITE-BACK REFERENCE
  logic [DELAY:1] out_valid_q;
  logic [DELAY:1] out_last_q;
  row_t [DELAY:1] out_row_even_q;
  row_t [DELAY:1] out_row_odd_q;
  bank_vector_t [DELAY:1] out_bank_even_q;
  bank_vector_t [DELAY:1] out_bank_odd_q;
  siso_lane_out_t [DELAY:1][NUM_SISO-1:0] out_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else if (ctrl_dp_flush) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[DELAY-1:1], siso_out.valid};
    end
  end

  always_ff @(posedge clk) begin
    out_last_q <= {out_last_q[DELAY-1:1], siso_out.last};
    out_row_even_q <= {out_row_even_q[DELAY-1:1], shadow_row_even_q[out_addr]};
    out_row_odd_q <= {out_row_odd_q[DELAY-1:1], shadow_row_odd_q[out_addr]};
    out_bank_even_q <= {out_bank_even_q[DELAY-1:1], shadow_bank_even_q[out_addr]};
    out_bank_odd_q <= {out_bank_odd_q[DELAY-1:1], shadow_bank_odd_q[out_addr]};
    out_lane_q <= {out_lane_q[DELAY-1:1], siso_out.lane};
  end

  // READ PATH
  a_issue_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) agu_issue.valid |-> banks_distinct(
      agu_issue.bank_even
  ) && banks_distinct(
      agu_issue.bank_odd
  ));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) perm_siso_rd.valid == issue_valid_q[DELAY]);

  a_read_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    perm_siso_rd.valid |->
      (perm_siso_rd.step == issue_q[DELAY].step) && (perm_siso_rd.last == issue_q[DELAY].last));

  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_read_lane
    a_read_data :
    assert property (@(posedge clk) disable iff (!rst_n)
      perm_siso_rd.valid |->
        (perm_siso_rd.lane[lane].even == row_even_q[DELAY-1][issue_q[DELAY].bank_even[lane]])
        && (perm_siso_rd.lane[lane].odd == row_odd_q[DELAY-1][issue_q[DELAY].bank_odd[lane]]));
  end

  // ROUTING STORE
  a_route_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    siso_out.valid |-> shadow_filled_q[out_addr] && (shadow_step_q[out_addr] == siso_out.step));

  a_route_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    route_rd_valid |-> route_rd_step == route_rd_expected_step);

  // WRITE PATH
  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n) perm_ext_wr.valid == out_valid_q[DELAY]);

  a_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    perm_ext_wr.valid |->
      (perm_ext_wr.row_even == out_row_even_q[DELAY])
      && (perm_ext_wr.row_odd == out_row_odd_q[DELAY])
      && (perm_ext_wr.last == out_last_q[DELAY]));

  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_write_lane
    a_write_data :
    assert property (@(posedge clk) disable iff (!rst_n)
      perm_ext_wr.valid |->
        (perm_ext_wr.data_even[out_bank_even_q[DELAY][lane]] == out_lane_q[DELAY][lane].even)
        && (perm_ext_wr.data_odd[out_bank_odd_q[DELAY][lane]] == out_lane_q[DELAY][lane].odd));
  end

endmodule
