// Read and write-back crossbars between the banked extrinsic RAMs and the lanes.

module htd_perm_net
  import htd_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       ctrl_dp_flush,
    input  agu_issue_t agu_issue,
    input  ext_row_t   ext_perm_rd_even,
    input  ext_row_t   ext_perm_rd_odd,
    output lane_read_t perm_siso_rd,
    // verilator lint_off UNUSEDSIGNAL
    // The old hard bits and the window end go to other units.
    input  siso_out_t  siso_out,
    // verilator lint_on UNUSEDSIGNAL
    output ext_write_t perm_ext_wr
);

  // Lane that reads or writes each bank in one step
  typedef struct packed {
    step_t                step;
    row_t                 row_even;
    row_t                 row_odd;
    lane_t [NUM_SISO-1:0] source_even;
    lane_t [NUM_SISO-1:0] source_odd;
  } route_t;

  localparam int unsigned ROUTE_WIDTH = $bits(route_t);

  typedef logic [NUM_SISO-1:0][EXT_ENTRY_WIDTH-1:0] entry_row_t;

  // Inverse of a bank permutation by a one-hot OR per bank
  function automatic logic [NUM_SISO-1:0][LANE_WIDTH-1:0] invert_banks(
      logic [NUM_SISO-1:0][LANE_WIDTH-1:0] bank);
    logic [NUM_SISO-1:0][LANE_WIDTH-1:0] source;
    source = '0;
    for (int unsigned target = 0; target < NUM_SISO; target++) begin
      for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
        if (bank[lane] == lane_t'(target)) begin
          source[target] = source[target] | lane_t'(lane);
        end
      end
    end
    return source;
  endfunction

  // READ PIPELINE
  logic rd_valid_s1;
  logic rd_last_s1;
  step_t rd_step_s1;
  row_t rd_row_even_s1;
  row_t rd_row_odd_s1;
  lane_t [NUM_SISO-1:0] rd_bank_even_s1;
  lane_t [NUM_SISO-1:0] rd_bank_odd_s1;
  logic rd_valid_s2;
  logic rd_last_s2;
  step_t rd_step_s2;
  logic rd_valid_s3;
  logic rd_last_s3;
  step_t rd_step_s3;
  entry_row_t rd_lane_even_s3;
  entry_row_t rd_lane_odd_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      rd_valid_s3 <= 1'b0;
    end else if (ctrl_dp_flush) begin
      rd_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      rd_valid_s3 <= 1'b0;
    end else begin
      rd_valid_s1 <= agu_issue.valid;
      rd_valid_s2 <= rd_valid_s1;
      rd_valid_s3 <= rd_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (agu_issue.valid) begin
      rd_last_s1 <= agu_issue.last;
      rd_step_s1 <= agu_issue.step;
      rd_row_even_s1 <= agu_issue.row_even;
      rd_row_odd_s1 <= agu_issue.row_odd;
      rd_bank_even_s1 <= agu_issue.bank_even;
      rd_bank_odd_s1 <= agu_issue.bank_odd;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_s1) begin
      rd_last_s2 <= rd_last_s1;
      rd_step_s2 <= rd_step_s1;
    end
    if (rd_valid_s2) begin
      rd_last_s3 <= rd_last_s2;
      rd_step_s3 <= rd_step_s2;
    end
  end

  // READ CROSSBARS
  htd_xbar #(
      .WIDTH(EXT_ENTRY_WIDTH)
  ) u_xbar_rd_even (
      .clk       (clk),
      .in_enable (rd_valid_s1),
      .mid_enable(rd_valid_s2),
      .in_data   (entry_row_t'(ext_perm_rd_even)),
      .in_select (rd_bank_even_s1),
      .out_data  (rd_lane_even_s3)
  );

  htd_xbar #(
      .WIDTH(EXT_ENTRY_WIDTH)
  ) u_xbar_rd_odd (
      .clk       (clk),
      .in_enable (rd_valid_s1),
      .mid_enable(rd_valid_s2),
      .in_data   (entry_row_t'(ext_perm_rd_odd)),
      .in_select (rd_bank_odd_s1),
      .out_data  (rd_lane_odd_s3)
  );

  always_comb begin
    perm_siso_rd.valid = rd_valid_s3;
    perm_siso_rd.last  = rd_last_s3;
    perm_siso_rd.step  = rd_step_s3;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      perm_siso_rd.lane[lane].even = ext_entry_t'(rd_lane_even_s3[lane]);
      perm_siso_rd.lane[lane].odd  = ext_entry_t'(rd_lane_odd_s3[lane]);
    end
  end

  // ROUTING STORE
  // Entries are written one cycle after the issue, which the SISO latency
  // covers many times over.
  route_t route_wr_entry;
  // verilator lint_off UNUSEDSIGNAL
  // The stored step is compared with the write-back step by the checker only.
  route_t route_rd_entry;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    route_wr_entry.step = rd_step_s1;
    route_wr_entry.row_even = rd_row_even_s1;
    route_wr_entry.row_odd = rd_row_odd_s1;
    route_wr_entry.source_even = invert_banks(rd_bank_even_s1);
    route_wr_entry.source_odd = invert_banks(rd_bank_odd_s1);
  end

  htd_ram_1r1w #(
      .DEPTH(ROUTE_DEPTH),
      .WIDTH(ROUTE_WIDTH)
  ) u_route_store (
      .clk       (clk),
      .write_en  (rd_valid_s1),
      .write_addr(rd_step_s1[ROUTE_ADDR_WIDTH-1:0]),
      .write_data(route_wr_entry),
      .write_mask({ROUTE_WIDTH{1'b1}}),
      .read_en   (siso_out.valid),
      .read_addr (siso_out.step[ROUTE_ADDR_WIDTH-1:0]),
      .read_data (route_rd_entry)
  );

  // WRITE-BACK PIPELINE
  logic wb_valid_s1;
  logic wb_last_s1;
  // verilator lint_off UNUSEDSIGNAL
  step_t wb_step_s1;  // for the checker
  // verilator lint_on UNUSEDSIGNAL
  entry_row_t wb_lane_even_s1;
  entry_row_t wb_lane_odd_s1;
  logic wb_valid_s2;
  logic wb_last_s2;
  row_t wb_row_even_s2;
  row_t wb_row_odd_s2;
  logic wb_valid_s3;
  logic wb_last_s3;
  row_t wb_row_even_s3;
  row_t wb_row_odd_s3;
  entry_row_t wb_bank_even_s3;
  entry_row_t wb_bank_odd_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_s1 <= 1'b0;
      wb_valid_s2 <= 1'b0;
      wb_valid_s3 <= 1'b0;
    end else if (ctrl_dp_flush) begin
      wb_valid_s1 <= 1'b0;
      wb_valid_s2 <= 1'b0;
      wb_valid_s3 <= 1'b0;
    end else begin
      wb_valid_s1 <= siso_out.valid;
      wb_valid_s2 <= wb_valid_s1;
      wb_valid_s3 <= wb_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (siso_out.valid) begin
      wb_last_s1 <= siso_out.last;
      wb_step_s1 <= siso_out.step;
      for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
        wb_lane_even_s1[lane] <= siso_out.lane[lane].even;
        wb_lane_odd_s1[lane]  <= siso_out.lane[lane].odd;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid_s1) begin
      wb_last_s2 <= wb_last_s1;
      wb_row_even_s2 <= route_rd_entry.row_even;
      wb_row_odd_s2 <= route_rd_entry.row_odd;
    end
    if (wb_valid_s2) begin
      wb_last_s3 <= wb_last_s2;
      wb_row_even_s3 <= wb_row_even_s2;
      wb_row_odd_s3 <= wb_row_odd_s2;
    end
  end

  // WRITE CROSSBARS
  htd_xbar #(
      .WIDTH(EXT_ENTRY_WIDTH)
  ) u_xbar_wr_even (
      .clk       (clk),
      .in_enable (wb_valid_s1),
      .mid_enable(wb_valid_s2),
      .in_data   (wb_lane_even_s1),
      .in_select (route_rd_entry.source_even),
      .out_data  (wb_bank_even_s3)
  );

  htd_xbar #(
      .WIDTH(EXT_ENTRY_WIDTH)
  ) u_xbar_wr_odd (
      .clk       (clk),
      .in_enable (wb_valid_s1),
      .mid_enable(wb_valid_s2),
      .in_data   (wb_lane_odd_s1),
      .in_select (route_rd_entry.source_odd),
      .out_data  (wb_bank_odd_s3)
  );

  always_comb begin
    perm_ext_wr.valid = wb_valid_s3;
    perm_ext_wr.last = wb_last_s3;
    perm_ext_wr.row_even = wb_row_even_s3;
    perm_ext_wr.row_odd = wb_row_odd_s3;
    for (int unsigned bank = 0; bank < NUM_SISO; bank++) begin
      perm_ext_wr.data_even[bank] = ext_entry_t'(wb_bank_even_s3[bank]);
      perm_ext_wr.data_odd[bank]  = ext_entry_t'(wb_bank_odd_s3[bank]);
    end
  end

endmodule
