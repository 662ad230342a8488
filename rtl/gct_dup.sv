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
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  win_t                          win_dup_i,
    output fit_rd_t                       ft_rd_o      [NumRegions],
    input  fit_out_t                      ft_rd_data_i [NumRegions],
    output logic                          keep_valid_o,
    output logic     [          EvtW-1:0] keep_event_o,
    output logic     [ThreadsPerLane-1:0] keep_o       [NumRegions],
    output logic                          rpt_valid_o,
    output logic     [          EvtW-1:0] rpt_event_o,
    output logic     [               6:0] rpt_removed_o[NumRegions]
);

  localparam int unsigned NumSlots = ThreadsPerLane;
  // one region has no neighbour, so its tracks are read once
  localparam int unsigned NumPasses = NumRegions > 1 ? 2 : 1;
  localparam int unsigned RowLatency = 3;
  localparam int unsigned DataPhase = 1 + ReadLatency;
  localparam int unsigned NeighbourPhase = DataPhase + NumSlots;
  localparam int unsigned ComparePhase = DataPhase + NumPasses * NumSlots;
  localparam int unsigned DonePhase = ComparePhase + RowLatency;
  // The formatter takes the previous event's mask at its own window start, which falls in this
  // window, so the new mask is held back. Phase 66 is the phase of the earlier all-pairs array.
  localparam int unsigned FormatTakePhase = WinFormat - WinDup - SlotCycles;
  localparam int unsigned KeepPhase = 66;
  localparam int unsigned KeepDeadline = 80;
  localparam int unsigned PhaseW = $clog2(KeepPhase + 1);
  localparam int unsigned LayerCountW = $clog2(NumLayers + 1);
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

  // fitted-track reads, one slot of every lane per cycle, then the same slots again for the
  // neighbour pass
  logic               data_phase;
  logic               data_neighbour;
  logic [ThreadW-1:0] data_slot;

  always_comb begin
    data_phase = active_q && 32'(phase_q) >= DataPhase && 32'(phase_q) < ComparePhase;
    data_neighbour = NumPasses > 1 && 32'(phase_q) >= NeighbourPhase;
    data_slot = data_neighbour ? ThreadW'(32'(phase_q) - NeighbourPhase) :
        ThreadW'(32'(phase_q) - DataPhase);
  end

  // read request, counted in its own register so that it leaves the unit registered
  fit_rd_t ft_rd_q;
  logic    ft_rd_again_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ft_rd_q       <= '0;
      ft_rd_again_q <= 1'b0;
    end else if (win_dup_i.start) begin
      ft_rd_q       <= '{valid: 1'b1, page: win_dup_i.desc.number[1:0], slot: '0};
      ft_rd_again_q <= 1'b0;
    end else if (ft_rd_q.valid) begin
      if (32'(ft_rd_q.slot) == NumSlots - 1) begin
        ft_rd_q.valid <= NumPasses > 1 && !ft_rd_again_q;
        ft_rd_q.slot  <= '0;
        ft_rd_again_q <= 1'b1;
      end else begin
        ft_rd_q.slot <= ft_rd_q.slot + 1'b1;
      end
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

  // One row per region. A row holds tracks of one region, so its order key leaves the region
  // out, and in the neighbour pass the row's parameter decides a tie between the regions.
  logic [NumSlots-1:0] row_valid            [NumRegions];
  logic [NumSlots-1:0] row_removed          [NumRegions];
  logic [NumSlots-1:0] row_neighbour_removed[NumRegions];

  for (genvar r = 0; r < NumRegions; r++) begin : g_row
    localparam int unsigned Neighbour = (r + NumRegions - 1) % NumRegions;
    // two regions are neighbours once, so only row 1 compares across
    localparam bit Compares = NumRegions > 2 || (NumRegions == 2 && r == 1);

    // verilator lint_off UNUSEDSIGNAL
    fitted_t                   shown;
    // verilator lint_on UNUSEDSIGNAL
    logic    [LayerCountW-1:0] layers;

    assign shown  = Compares && data_neighbour ? track[Neighbour] : track[r];

    // inverted so that more hit layers sort first
    assign layers = ~LayerCountW'($countones(shown.hit));

    gct_dup_row #(
        .NeighbourFirst(r != 0)
    ) u_row (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .clear_i            (win_dup_i.start),
        .load_i             (data_phase && !data_neighbour),
        .neighbour_i        (data_phase && data_neighbour && Compares),
        .slot_i             (data_slot),
        .valid_i            (shown.valid),
        .order_i            ({layers, shown.chi2, shown.cid.stype, shown.cid.index}),
        .hit_i              (shown.hit),
        .origin_i           (shown.origin),
        .valid_o            (row_valid[r]),
        .removed_o          (row_removed[r]),
        .neighbour_removed_o(row_neighbour_removed[r])
    );
  end

  // own removals and those found by the next row's neighbour pass
  logic [NumSlots-1:0] removed[NumRegions];

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      removed[r] = row_removed[r] | row_neighbour_removed[(r+1)%NumRegions];
    end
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
          keep_q[r]          <= row_valid[r] & ~removed[r];
          removed_count_q[r] <= 7'($countones(row_valid[r] & removed[r]));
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
  `GCT_ASSERT_INIT(fitted_record_known, $bits(fit_out_t) == $bits(fitted_t) || $bits(fit_out_t)
                   == $bits(fitted5_t))
  `GCT_ASSERT(start_while_idle, win_dup_i.start |-> !active_q)
  `GCT_ASSERT(
      read_in_phase,
      ft_rd_q.valid == (active_q && 32'(phase_q) >= 1 && 32'(phase_q) <= NumPasses * NumSlots))
  `GCT_ASSERT(read_page, ft_rd_q.valid |-> ft_rd_q.page == number_q[1:0])
  `GCT_ASSERT(
      read_position,
      ft_rd_q.valid |-> 32'(ft_rd_q.slot) + (ft_rd_again_q ? NumSlots : 0) + 1 == 32'(phase_q))
  for (genvar r = 0; r < NumRegions; r++) begin : g_region_check
    `GCT_ASSERT(lane_is_region, data_phase && track[r].valid |-> 32'(track[r].cid.region) == r)
    `GCT_ASSERT(neighbour_removed_is_valid,
                active_q && 32'(phase_q) == KeepPhase |-> (removed[r] & ~row_valid[r]) == '0)
  end
  // verilator lint_on SYNCASYNCNET

endmodule
