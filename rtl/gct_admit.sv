`include "gct_assert.svh"

module gct_admit
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter int unsigned NumRegions = gct_pkg::NumRegions,
    // verilator lint_on VARHIDDEN
    parameter int unsigned NumTypes   = NumSeedTypes,
    // cand5_t and fit5_wr_t in the displaced build, as the struct or a vector of its width
    parameter type cand_in_t = cand_t,
    parameter type fit_in_t = fit_wr_t,
    // reset value of the fit quotas, whose defaults differ in the displaced build
    parameter logic [gct_pkg::NumRegions-1:0][NumSeedTypesMax-1:0][FitQuotaW-1:0] DefaultFitQuota =
        gct_const_pkg::DefaultConsts.fit_quota
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  win_t                         win_admit_i,
    input  const_wr_t                    const_wr_i,
    output cand_rd_t                     cb_rd_o        [NumRegions],
    input  cand_in_t  [SeedsPerPass-1:0] cb_rd_data_i   [NumRegions],
    output fit_in_t                      fit_wr_o       [NumRegions],
    output logic                         rpt_valid_o,
    output logic      [        EvtW-1:0] rpt_event_o,
    output logic      [ AdmitCountW-1:0] rpt_guest_o    [NumRegions],
    output logic      [ AdmitCountW-1:0] rpt_merge_o    [NumRegions],
    output logic      [      SeedIdxW:0] rpt_fit_trunc_o[NumRegions][NumTypes]
);

  localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass);
  localparam int unsigned NumRows = NumTypes * SeedsPerEngine / SeedsPerPass;
  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned ReadDeadline = 48;
  localparam int unsigned WriteDeadline = 80;
  // The rows of an event reach the candidate buffer from FirstRow cycles after its match window
  // starts, one grant pair a cycle, and a region's rows that wait for a write port are written
  // within half a page of cycles after the last. With eleven seed types that can be the cycle of
  // the first read, so the reads start one phase later there.
  localparam int unsigned FirstRow = 20;
  localparam int unsigned RowsWritten = FirstRow + MatchPasses / GrantsPerCycle + NumRows / 2;
  localparam int unsigned ReadStart = (RowsWritten > WinAdmit - WinMatch + 1) ?
      RowsWritten - (WinAdmit - WinMatch) : 1;
  localparam int unsigned DataPhase = ReadStart + ReadLatency;
  // the slots are written after the decision on the last row, two stages behind its read data
  localparam int unsigned FillPhase = DataPhase + NumRows + 2;
  localparam int unsigned ReportPhase = FillPhase + NumSlots;
  localparam int unsigned PhaseW = $clog2(ReportPhase + 1);

  // window sequence
  logic              active_q;
  logic [PhaseW-1:0] phase_q;
  logic [  EvtW-1:0] number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
      number_q <= '0;
    end else if (win_admit_i.start) begin
      active_q <= 1'b1;
      phase_q  <= PhaseW'(1);
      number_q <= win_admit_i.desc.number;
    end else if (active_q) begin
      active_q <= 32'(phase_q) != ReportPhase;
      phase_q  <= phase_q + 1'b1;
    end
  end

  // candidate rows in canonical order, then the slots in order
  logic               data_phase;
  logic [  TypeW-1:0] data_type;
  logic               fill_phase;
  logic [ThreadW-1:0] fill_slot;

  always_comb begin
    data_phase = active_q && 32'(phase_q) >= DataPhase && 32'(phase_q) < DataPhase + NumRows;
    data_type  = TypeW'((32'(phase_q) - DataPhase) >> PassW);
    fill_phase = active_q && 32'(phase_q) >= FillPhase && 32'(phase_q) < ReportPhase;
    fill_slot  = ThreadW'(32'(phase_q) - FillPhase);
  end

  // read request, counted in its own register so that it leaves the unit registered
  logic     read_go;
  logic     read_page;
  cand_rd_t cb_rd_q;

  if (ReadStart == 1) begin : g_read_at_start
    assign read_go   = win_admit_i.start;
    assign read_page = win_admit_i.desc.number[0];
  end else begin : g_read_later
    assign read_go   = active_q && 32'(phase_q) == ReadStart - 1;
    assign read_page = number_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_rd_q <= '0;
    end else if (read_go) begin
      cb_rd_q <= '{valid: 1'b1, page: read_page, row: '0};
    end else if (cb_rd_q.valid) begin
      cb_rd_q.valid <= 32'(cb_rd_q.row) != NumRows - 1;
      cb_rd_q.row   <= cb_rd_q.row + 1'b1;
    end
  end

  // fit quotas of both banks
  function automatic logic [NumRegions-1:0][NumTypes-1:0][FitQuotaW-1:0] default_quota();
    logic [NumRegions-1:0][NumTypes-1:0][FitQuotaW-1:0] quota;
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        quota[r][s] = DefaultFitQuota[r][s];
      end
    end
    return quota;
  endfunction

  logic [NumRegions-1:0][NumTypes-1:0][FitQuotaW-1:0] quota_table;

  gct_table_copy #(
      .Table  (TBL_FIT_QUOTA),
      .Rows   (NumRegions),
      .Cols   (NumTypes),
      .Width  (FitQuotaW),
      .Default(default_quota())
  ) u_quota (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (win_admit_i.desc.bank),
      .banks_o   (),
      .table_o   (quota_table)
  );

  // regions
  logic [   NumTypes-1:0][FitQuotaW-1:0] quota[NumRegions];
  logic [AdmitCountW-1:0]                guest[NumRegions];
  logic [AdmitCountW-1:0]                merge[NumRegions];
  logic [   NumTypes-1:0][   SeedIdxW:0] trunc[NumRegions];

  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    for (genvar s = 0; s < NumTypes; s++) begin : g_type
      assign quota[r][s] = quota_table[r][s];
      assign rpt_fit_trunc_o[r][s] = trunc[r][s];
    end

    assign cb_rd_o[r] = cb_rd_q;

    gct_admit_lane #(
        .NumTypes (NumTypes),
        .cand_in_t(cand_in_t),
        .fit_in_t (fit_in_t)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (win_admit_i.start),
        .quota_i     (quota[r]),
        .page_i      (number_q[1:0]),
        .row_valid_i (data_phase),
        .row_type_i  (data_type),
        .row_i       (cb_rd_data_i[r]),
        .fill_valid_i(fill_phase),
        .fill_slot_i (fill_slot),
        .fit_wr_o    (fit_wr_o[r]),
        .guest_o     (guest[r]),
        .merge_o     (merge[r]),
        .trunc_o     (trunc[r])
    );

    assign rpt_guest_o[r] = guest[r];
    assign rpt_merge_o[r] = merge[r];
  end

  // report
  logic rpt_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q <= 1'b0;
    end else begin
      rpt_valid_q <= active_q && 32'(phase_q) == ReportPhase;
    end
  end

  assign rpt_valid_o = rpt_valid_q;
  assign rpt_event_o = number_q;

  // phases of the row reads
  logic read_phase;

  assign read_phase = active_q && 32'(phase_q) >= ReadStart && 32'(phase_q) < ReadStart + NumRows;

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(reads_fit_deadline, ReadStart + NumRows <= ReadDeadline + 1)
  `GCT_ASSERT_INIT(report_fits_window, ReportPhase < WriteDeadline)
  `GCT_ASSERT_INIT(rows_fit_read_port, NumRows <= 2 ** CandRowW)
  `GCT_ASSERT(start_while_idle, win_admit_i.start |-> !active_q)
  `GCT_ASSERT(read_in_phase, cb_rd_q.valid == read_phase)
  `GCT_ASSERT(read_row, cb_rd_q.valid |-> cb_rd_q.row == CandRowW'(32'(phase_q) - ReadStart))
  `GCT_ASSERT(read_of_event_page, cb_rd_q.valid |-> cb_rd_q.page == number_q[0])
  // verilator lint_on SYNCASYNCNET

endmodule
