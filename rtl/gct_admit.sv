`include "gct_assert.svh"

module gct_admit
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter int unsigned NumRegions = gct_pkg::NumRegions,
    // verilator lint_on VARHIDDEN
    parameter int unsigned NumTypes   = NumSeedTypes
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  win_t                     win_admit_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the fit quotas of the constant banks are used here
    input  const_bank_t              cfg_i          [         2],
    // verilator lint_on UNUSEDSIGNAL
    output cand_rd_t                 cb_rd_o        [NumRegions],
    input  cand_t                    cb_rd_data_i   [NumRegions],
    output fit_wr_t                  fit_wr_o       [NumRegions],
    output logic                     rpt_valid_o,
    output logic        [  EvtW-1:0] rpt_event_o,
    output logic        [CountW-1:0] rpt_guest_o    [NumRegions],
    output logic        [CountW-1:0] rpt_merge_o    [NumRegions],
    output logic        [SeedIdxW:0] rpt_fit_trunc_o[NumRegions][NumTypes]
);

  localparam int unsigned NumPos = NumTypes * SeedsPerEngine;
  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned ReadDeadline = 48;
  localparam int unsigned WriteDeadline = 80;
  localparam int unsigned DataPhase = 1 + ReadLatency;
  // empty slots follow the decision on the last candidate, two stages behind its read data
  localparam int unsigned FillPhase = DataPhase + NumPos + 2;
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

  // candidate reads in canonical order
  logic               data_phase;
  logic [  TypeW-1:0] data_type;
  logic               fill_phase;
  logic [ThreadW-1:0] fill_slot;

  always_comb begin
    data_phase = active_q && 32'(phase_q) >= DataPhase && 32'(phase_q) < DataPhase + NumPos;
    data_type  = TypeW'((32'(phase_q) - DataPhase) >> SeedIdxW);
    fill_phase = active_q && 32'(phase_q) >= FillPhase && 32'(phase_q) < ReportPhase;
    fill_slot  = ThreadW'(32'(phase_q) - FillPhase);
  end

  // read request, counted in its own register so that it leaves the unit registered
  cand_rd_t cb_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_rd_q <= '0;
    end else if (win_admit_i.start) begin
      cb_rd_q <= '{valid: 1'b1, page: win_admit_i.desc.number[0], pos: '0};
    end else if (cb_rd_q.valid) begin
      cb_rd_q.valid <= 32'(cb_rd_q.pos) != NumPos - 1;
      cb_rd_q.pos   <= cb_rd_q.pos + 1'b1;
    end
  end

  // regions
  logic [NumTypes-1:0][FitQuotaW-1:0] quota[NumRegions];
  logic [  CountW-1:0]                guest[NumRegions];
  logic [  CountW-1:0]                merge[NumRegions];
  logic [NumTypes-1:0][   SeedIdxW:0] trunc[NumRegions];

  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    for (genvar s = 0; s < NumTypes; s++) begin : g_type
      assign quota[r][s] = cfg_i[win_admit_i.desc.bank].fit_quota[r][s];
      assign rpt_fit_trunc_o[r][s] = trunc[r][s];
    end

    assign cb_rd_o[r] = cb_rd_q;

    gct_admit_lane #(
        .NumTypes(NumTypes)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (win_admit_i.start),
        .quota_i     (quota[r]),
        .page_i      (number_q[1:0]),
        .cand_valid_i(data_phase),
        .cand_type_i (data_type),
        .cand_i      (cb_rd_data_i[r]),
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

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(reads_fit_deadline, NumPos <= ReadDeadline)
  `GCT_ASSERT_INIT(report_fits_window, ReportPhase < WriteDeadline)
  `GCT_ASSERT(start_while_idle, win_admit_i.start |-> !active_q)
  `GCT_ASSERT(read_in_phase,
              cb_rd_q.valid == (active_q && 32'(phase_q) >= 1 && 32'(phase_q) <= NumPos))
  `GCT_ASSERT(read_position,
              cb_rd_q.valid |-> cb_rd_q.pos == PosW'(phase_q - 1'b1) && cb_rd_q.page == number_q[0])
  // verilator lint_on SYNCASYNCNET

endmodule
