`include "gct_assert.svh"

module gct_dup
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter int unsigned NumRegions = gct_pkg::NumRegions
    // verilator lint_on VARHIDDEN
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  win_t                         win_dup_i,
    output fit_rd_t                      ft_rd_o      [NumRegions],
    input  fitted_t                      ft_rd_data_i [NumRegions],
    output logic                         keep_valid_o,
    output logic    [          EvtW-1:0] keep_event_o,
    output logic    [ThreadsPerLane-1:0] keep_o       [NumRegions],
    output logic                         rpt_valid_o,
    output logic    [          EvtW-1:0] rpt_event_o,
    output logic    [               6:0] rpt_removed_o[NumRegions]
);

  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned NumTracks = NumRegions * NumSlots;
  localparam int unsigned NumRows = 2;
  localparam int unsigned NumPasses = NumTracks / NumRows;
  localparam int unsigned IdxW = $clog2(NumTracks);
  localparam int unsigned OrderW = Chi2W + CidW;
  localparam int unsigned RowLatency = 3;
  localparam int unsigned DataPhase = 1 + ReadLatency;
  localparam int unsigned ComparePhase = DataPhase + NumSlots;
  localparam int unsigned KeepPhase = ComparePhase + NumPasses + RowLatency;
  localparam int unsigned KeepDeadline = 80;
  localparam int unsigned PhaseW = $clog2(KeepPhase + 1);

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

  // track store
  logic    [NumTracks-1:0]                valid_q;
  logic    [NumTracks-1:0][   OrderW-1:0] order_q;
  logic    [NumTracks-1:0][NumLayers-1:0] hit_q;
  origin_t [NumTracks-1:0][NumLayers-1:0] origin_q;
  logic    [NumTracks-1:0]                removed_q;

  logic    [  NumRows-1:0]                row_done;
  logic    [  NumRows-1:0][     IdxW-1:0] row_index;
  logic    [  NumRows-1:0]                row_removed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      removed_q <= '0;
    end else if (win_dup_i.start) begin
      valid_q   <= '0;
      removed_q <= '0;
    end else begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int k = 0; k < NumSlots; k++) begin
          if (data_phase && 32'(data_slot) == k) begin
            valid_q[r*NumSlots+k] <= ft_rd_data_i[r].valid;
          end
        end
      end
      for (int i = 0; i < NumRows; i++) begin
        if (row_done[i]) begin
          removed_q[row_index[i]] <= row_removed[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < NumRegions; r++) begin
      for (int k = 0; k < NumSlots; k++) begin
        if (data_phase && 32'(data_slot) == k) begin
          order_q[r*NumSlots+k] <= {ft_rd_data_i[r].chi2, ft_rd_data_i[r].cid};
          hit_q[r*NumSlots+k]   <= ft_rd_data_i[r].hit;
          for (int l = 0; l < NumLayers; l++) begin
            origin_q[r*NumSlots+k][l] <= ft_rd_data_i[r].hit[l] ? ft_rd_data_i[r].origin[l] : '0;
          end
        end
      end
    end
  end

  // comparator rows, track 2p+i on row i in pass p
  logic            compare_phase;
  logic [IdxW-1:0] pass_base;

  always_comb begin
    compare_phase = active_q && 32'(phase_q) >= ComparePhase
                    && 32'(phase_q) < ComparePhase + NumPasses;
    pass_base = IdxW'(NumRows * (32'(phase_q) - ComparePhase));
  end

  for (genvar i = 0; i < NumRows; i++) begin : g_row
    gct_dup_row #(
        .NumTracks(NumTracks)
    ) u_row (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .issue_i     (compare_phase),
        .index_i     (pass_base + IdxW'(i)),
        .valid_i     (valid_q),
        .order_i     (order_q),
        .hit_i       (hit_q),
        .origin_i    (origin_q),
        .done_o      (row_done[i]),
        .done_index_o(row_index[i]),
        .removed_o   (row_removed[i])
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
          keep_q[r] <= valid_q[r*NumSlots+:NumSlots] & ~removed_q[r*NumSlots+:NumSlots];
          removed_count_q[r] <= 7'($countones(
              valid_q[r*NumSlots+:NumSlots] & removed_q[r*NumSlots+:NumSlots]
          ));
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
  `GCT_ASSERT_INIT(rows_divide_tracks, NumTracks % NumRows == 0)
  `GCT_ASSERT_INIT(keep_fits_window, KeepPhase < KeepDeadline)
  `GCT_ASSERT(start_while_idle, win_dup_i.start |-> !active_q)
  `GCT_ASSERT(read_in_phase,
              ft_rd_q.valid == (active_q && 32'(phase_q) >= 1 && 32'(phase_q) <= NumSlots))
  `GCT_ASSERT(
      read_position,
      ft_rd_q.valid |-> ft_rd_q.slot == ThreadW'(phase_q - 1'b1) && ft_rd_q.page == number_q[1:0])
  `GCT_ASSERT(rows_finish_in_window, |row_done |-> active_q)
  // verilator lint_on SYNCASYNCNET

endmodule
