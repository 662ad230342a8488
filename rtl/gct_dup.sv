`include "gct_assert.svh"

module gct_dup
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter int unsigned NumRegions = gct_pkg::NumRegions,
    // verilator lint_on VARHIDDEN
    // fitted5_t in the displaced build, as the struct or a vector of its width
    parameter type fit_out_t = fitted_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  win_t                         win_dup_i,
    output fit_rd_t                      ft_rd_o      [NumRegions],
    input  fit_out_t                     ft_rd_data_i [NumRegions],
    output logic                         keep_valid_o,
    output logic    [          EvtW-1:0] keep_event_o,
    output logic    [ThreadsPerLane-1:0] keep_o       [NumRegions],
    output logic                         rpt_valid_o,
    output logic    [          EvtW-1:0] rpt_event_o,
    output logic    [               6:0] rpt_removed_o[NumRegions]
);

  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned RowLatency = 3;
  localparam int unsigned DataPhase = 1 + ReadLatency;
  localparam int unsigned ComparePhase = DataPhase + NumSlots;
  localparam int unsigned DonePhase = ComparePhase + RowLatency;
  // The formatter takes the previous event's mask at its own window start, which falls in this
  // window, so the new mask is held back. Phase 66 is the phase of the earlier all-pairs array.
  localparam int unsigned FormatTakePhase = WinFormat - WinDup - SlotCycles;
  localparam int unsigned KeepPhase = 66;
  localparam int unsigned KeepDeadline = 80;
  localparam int unsigned PhaseW = $clog2(KeepPhase + 1);
  localparam bit FitD0 = $bits(fit_out_t) == $bits(fitted5_t);

  // window sequence
  logic              active_q;
  logic [PhaseW-1:0] phase_q;
  logic [  EvtW-1:0] number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
      number_q <= '0;
    end else if (win_dup_i.start) begin
      active_q <= 1'b1;
      phase_q  <= PhaseW'(1);
      number_q <= win_dup_i.desc.number;
    end else if (active_q) begin
      active_q <= 32'(phase_q) != KeepPhase;
      phase_q  <= phase_q + 1'b1;
    end
  end

  // fitted-track reads, one slot of every lane per cycle
  logic               data_phase;
  logic [ThreadW-1:0] data_slot;

  always_comb begin
    data_phase = active_q && 32'(phase_q) >= DataPhase && 32'(phase_q) < ComparePhase;
    data_slot  = ThreadW'(32'(phase_q) - DataPhase);
  end

  // read request, counted in its own register so that it leaves the unit registered
  fit_rd_t ft_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ft_rd_q <= '0;
    end else if (win_dup_i.start) begin
      ft_rd_q <= '{valid: 1'b1, page: win_dup_i.desc.number[1:0], slot: '0};
    end else if (ft_rd_q.valid) begin
      ft_rd_q.valid <= 32'(ft_rd_q.slot) != NumSlots - 1;
      ft_rd_q.slot  <= ft_rd_q.slot + 1'b1;
    end
  end

  for (genvar r = 0; r < NumRegions; r++) begin : g_read
    assign ft_rd_o[r] = ft_rd_q;
  end

  // the tracks as the rule reads them, without d0
  // verilator lint_off UNUSEDSIGNAL
  // the rule reads no helix and no chi-square of a layer
  fitted_t track[NumRegions];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar r = 0; r < NumRegions; r++) begin : g_track
    if (FitD0) begin : g_fitted
      // verilator lint_off UNUSEDSIGNAL
      fitted5_t wide;
      // verilator lint_on UNUSEDSIGNAL

      assign wide = ft_rd_data_i[r];
      assign track[r] = fitted_of(wide);
    end else begin : g_prompt
      assign track[r] = ft_rd_data_i[r];
    end
  end

  // one row per region, each comparing the pairs of its own lane, where every canonical id has
  // the region of the lane, so the order leaves the region out
  logic [NumSlots-1:0] row_valid  [NumRegions];
  logic [NumSlots-1:0] row_removed[NumRegions];

  for (genvar r = 0; r < NumRegions; r++) begin : g_row
    gct_dup_row u_row (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (win_dup_i.start),
        .load_i   (data_phase),
        .slot_i   (data_slot),
        .valid_i  (track[r].valid),
        .order_i  ({track[r].chi2, track[r].cid.stype, track[r].cid.index}),
        .hit_i    (track[r].hit),
        .origin_i (track[r].origin),
        .valid_o  (row_valid[r]),
        .removed_o(row_removed[r])
    );
  end

  // keep mask and removed counts
  logic                      keep_valid_q;
  logic [          EvtW-1:0] keep_event_q;
  logic [ThreadsPerLane-1:0] keep_q         [NumRegions];
  logic [               6:0] removed_count_q[NumRegions];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_valid_q <= 1'b0;
      keep_event_q <= '0;
      for (int r = 0; r < NumRegions; r++) begin
        keep_q[r]          <= '0;
        removed_count_q[r] <= '0;
      end
    end else begin
      keep_valid_q <= active_q && 32'(phase_q) == KeepPhase;
      if (active_q && 32'(phase_q) == KeepPhase) begin
        keep_event_q <= number_q;
        for (int r = 0; r < NumRegions; r++) begin
          keep_q[r]          <= row_valid[r] & ~row_removed[r];
          removed_count_q[r] <= 7'($countones(row_valid[r] & row_removed[r]));
        end
      end
    end
  end

  assign keep_valid_o  = keep_valid_q;
  assign keep_event_o  = keep_event_q;
  assign keep_o        = keep_q;
  assign rpt_valid_o   = keep_valid_q;
  assign rpt_event_o   = keep_event_q;
  assign rpt_removed_o = removed_count_q;

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(rows_done_before_keep, DonePhase <= KeepPhase)
  `GCT_ASSERT_INIT(keep_after_format_take, KeepPhase > FormatTakePhase)
  `GCT_ASSERT_INIT(keep_fits_window, KeepPhase < KeepDeadline)
  `GCT_ASSERT_INIT(fitted_record_known,
                   $bits(fit_out_t) == $bits(fitted_t) || $bits(fit_out_t) == $bits(fitted5_t))
  `GCT_ASSERT(start_while_idle, win_dup_i.start |-> !active_q)
  `GCT_ASSERT(read_in_phase,
              ft_rd_q.valid == (active_q && 32'(phase_q) >= 1 && 32'(phase_q) <= NumSlots))
  `GCT_ASSERT(
      read_position,
      ft_rd_q.valid |-> ft_rd_q.slot == ThreadW'(phase_q - 1'b1) && ft_rd_q.page == number_q[1:0])
  for (genvar r = 0; r < NumRegions; r++) begin : g_region_check
    `GCT_ASSERT(lane_is_region,
                data_phase && track[r].valid |-> 32'(track[r].cid.region) == r)
  end
  // verilator lint_on SYNCASYNCNET

endmodule
