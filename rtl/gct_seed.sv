`include "gct_assert.svh"

module gct_seed
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the array size is a parameter so that the array can be built at reduced sizes
    parameter int unsigned NumRegions = 8,
    // verilator lint_on VARHIDDEN
    parameter int unsigned NumTypes   = NumSeedTypes,
    parameter type         seed_rec_t = seed_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input win_t win_seed_i,
    input const_wr_t const_wr_i,
    input mem_stream_t stream_i[NumRegions*MemsPerRegion],
    input seed_rd_t sb_rd_i[GrantsPerCycle],
    output seed_rec_t sb_rd_data_o[GrantsPerCycle][SeedsPerPass],
    output logic [SeedIdxW:0] sb_count_o[SeedPages][NumRegions][NumTypes],
    output logic rpt_valid_o,
    output logic [EvtW-1:0] rpt_event_o,
    output logic [TruncW-1:0] rpt_pair_trunc_o[NumRegions][NumTypes],
    output logic [TruncW-1:0] rpt_sbuf_trunc_o[NumRegions][NumTypes]
);

  localparam int unsigned NumEngines = NumRegions * NumTypes;
  localparam int unsigned EngineW = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int unsigned BankW = $clog2(SeedsPerPass);
  localparam int unsigned IndexRowW = SeedIdxW - BankW;
  localparam int unsigned Rows = SeedsPerEngine / SeedsPerPass;

  // event of the current window
  logic            start;
  logic            page_q;
  logic [EvtW-1:0] event_q;

  assign start = win_seed_i.start && win_seed_i.desc.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q  <= 1'b0;
      event_q <= '0;
    end else if (start) begin
      page_q  <= win_seed_i.desc.number[0];
      event_q <= win_seed_i.desc.number;
    end
  end

  // table writes, registered once more for the fan-out to the engines
  const_wr_t const_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_wr_q <= '0;
    end else begin
      const_wr_q <= const_wr_i;
    end
  end

  // seeding cuts of both banks, one copy a column and one row a seed type
  // The engines select the bank themselves, so both banks are passed on.
  logic [1:0][NumTypes-1:0][ WindowW-1:0] pair_dphi;
  logic [1:0][NumTypes-1:0][ WindowW-1:0] pair_dz;
  logic [1:0][NumTypes-1:0][GapBaseW-1:0] gap_base;
  logic [1:0][NumTypes-1:0][    CutW-1:0] rinv_max;
  logic [1:0][NumTypes-1:0][    CutW-1:0] z0_max;

  gct_table_copy #(
      .Table   (TBL_CUTS),
      .Rows    (NumTypes),
      .Width   (WindowW),
      .FirstCol(0),
      .Default (gct_const_pkg::DefaultConsts.pair_dphi[NumTypes-1:0])
  ) u_pair_dphi (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_q),
      .bank_i    (1'b0),
      .banks_o   (pair_dphi),
      .table_o   ()
  );

  gct_table_copy #(
      .Table   (TBL_CUTS),
      .Rows    (NumTypes),
      .Width   (WindowW),
      .FirstCol(1),
      .Default (gct_const_pkg::DefaultConsts.pair_dz[NumTypes-1:0])
  ) u_pair_dz (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_q),
      .bank_i    (1'b0),
      .banks_o   (pair_dz),
      .table_o   ()
  );

  gct_table_copy #(
      .Table   (TBL_CUTS),
      .Rows    (NumTypes),
      .Width   (GapBaseW),
      .FirstCol(2),
      .Default (gct_const_pkg::DefaultConsts.gap_base[NumTypes-1:0])
  ) u_gap_base (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_q),
      .bank_i    (1'b0),
      .banks_o   (gap_base),
      .table_o   ()
  );

  gct_table_copy #(
      .Table   (TBL_CUTS),
      .Rows    (NumTypes),
      .Width   (CutW),
      .FirstCol(3),
      .Default (gct_const_pkg::DefaultConsts.rinv_max[NumTypes-1:0])
  ) u_rinv_max (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_q),
      .bank_i    (1'b0),
      .banks_o   (rinv_max),
      .table_o   ()
  );

  gct_table_copy #(
      .Table   (TBL_CUTS),
      .Rows    (NumTypes),
      .Width   (CutW),
      .FirstCol(4),
      .OpenCol (NumTypes <= FirstTripletType),
      .Default (z0_default())
  ) u_z0_max (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_q),
      .bank_i    (1'b0),
      .banks_o   (z0_max),
      .table_o   ()
  );

  seed_cuts_t [1:0] cuts[NumTypes];

  for (genvar s = 0; s < NumTypes; s++) begin : g_cuts
    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign cuts[s][b] = '{
              pair_dphi: pair_dphi[b][s],
              pair_dz: pair_dz[b][s],
              gap_base: gap_base[b][s],
              rinv_max: rinv_max[b][s],
              z0_max: z0_max[b][s]
          };
    end
  end

  // read addresses, registered from the requests
  logic                      read_valid_q [GrantsPerCycle];
  logic      [  EngineW-1:0] read_engine_q[GrantsPerCycle];
  logic                      read_page_q  [GrantsPerCycle];
  logic      [ SeedIdxW-1:0] read_index_q [GrantsPerCycle];
  logic      [IndexRowW-1:0] read_row     [GrantsPerCycle] [SeedsPerPass];
  seed_rec_t                 view         [GrantsPerCycle] [SeedsPerPass] [NumEngines];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < GrantsPerCycle; g++) begin
        read_valid_q[g] <= 1'b0;
      end
    end else begin
      for (int g = 0; g < GrantsPerCycle; g++) begin
        read_valid_q[g] <= sb_rd_i[g].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GrantsPerCycle; g++) begin
      read_engine_q[g] <= EngineW'(32'(sb_rd_i[g].region) * NumTypes + 32'(sb_rd_i[g].tidx));
      read_page_q[g]   <= sb_rd_i[g].page;
      read_index_q[g]  <= sb_rd_i[g].index;
    end
  end

  // bank m holds the one seed of index..index+3 that falls in it, one row further on for the
  // banks below the first
  always_comb begin
    for (int g = 0; g < GrantsPerCycle; g++) begin
      for (int m = 0; m < SeedsPerPass; m++) begin
        read_row[g][m] = read_index_q[g][SeedIdxW-1:BankW]
            + IndexRowW'(BankW'(m) < read_index_q[g][BankW-1:0]);
      end
    end
  end

  // engines
  logic                     wr_valid  [NumEngines];
  logic                     wr_page   [NumEngines];
  logic      [SeedIdxW-1:0] wr_index  [NumEngines];
  seed_rec_t                wr_seed   [NumEngines];
  seed_t                    pair_seed [NumEngines];
  logic                     done      [NumEngines];
  logic      [  TruncW-1:0] pair_trunc[NumEngines];
  logic      [  TruncW-1:0] sbuf_trunc[NumEngines];

  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    for (genvar s = 0; s < NumTypes; s++) begin : g_type
      localparam int unsigned Engine = r * NumTypes + s;
      localparam seed_layers_t Layers = SeedLayers[s];
      if (!Layers.triplet) begin : g_pair
        localparam int unsigned InnerMem = seed_memory(r, Layers.inner, Layers.half);
        localparam int unsigned OuterMem = seed_memory(r, Layers.outer, Layers.half);

        gct_seed_engine #(
            .SeedType(s)
        ) u_engine (
            .clk_i       (clk_i),
            .rst_ni      (rst_ni),
            .start_i     (start),
            .bank_i      (win_seed_i.desc.bank),
            .cuts_i      (cuts[s]),
            .const_wr_i  (const_wr_q),
            .inner_i     (stream_i[InnerMem]),
            .outer_i     (stream_i[OuterMem]),
            .wr_valid_o  (wr_valid[Engine]),
            .wr_index_o  (wr_index[Engine]),
            .wr_seed_o   (pair_seed[Engine]),
            // verilator lint_off PINCONNECTEMPTY
            // a pair type confirms no third stub
            .wr_primary_o(),
            // verilator lint_on PINCONNECTEMPTY
            .done_o      (done[Engine]),
            .pair_trunc_o(pair_trunc[Engine]),
            .sbuf_trunc_o(sbuf_trunc[Engine])
        );
      end

      // seed buffer of the engine, seed number i in bank i mod 4
      seed_rec_t buffer_q[SeedPages][SeedsPerPass][Rows];

      always_ff @(posedge clk_i) begin
        if (wr_valid[Engine]) begin
          buffer_q[wr_page[Engine]][wr_index[Engine][BankW-1:0]]
              [wr_index[Engine][SeedIdxW-1:BankW]] <= wr_seed[Engine];
        end
      end

      for (genvar g = 0; g < GrantsPerCycle; g++) begin : g_view
        for (genvar m = 0; m < SeedsPerPass; m++) begin : g_bank
          assign view[g][m][Engine] = buffer_q[read_page_q[g]][m][read_row[g][m]];
        end
      end
    end
  end

  // seed counts
  logic [SeedIdxW:0] count_q[SeedPages][NumEngines];

  // A page count is cleared by its own window start, even for an empty slot, while the
  // other page keeps the seeds that the match unit is reading.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < SeedPages; p++) begin
        for (int e = 0; e < NumEngines; e++) begin
          count_q[p][e] <= '0;
        end
      end
    end else begin
      for (int e = 0; e < NumEngines; e++) begin
        if (wr_valid[e]) begin
          count_q[wr_page[e]][e] <= {1'b0, wr_index[e]} + 1'b1;
        end
        if (win_seed_i.start) begin
          count_q[win_seed_i.desc.number[0]][e] <= '0;
        end
      end
    end
  end

  // pair engines write the page of the current window, in the record of the build
  for (genvar e = 0; e < NumEngines; e++) begin : g_pair_write
    if (!SeedLayers[e%NumTypes].triplet) begin : g_pair
      assign wr_page[e] = page_q;
      if ($bits(seed_rec_t) == $bits(seed3_t)) begin : g_wide
        assign wr_seed[e] = seed3_of(pair_seed[e]);
      end else begin : g_narrow
        assign wr_seed[e] = pair_seed[e];
      end
    end
  end

  // triplet engines
  // Without triplet types every cut column past the rinv cut writes the z0 cut. With them,
  // columns 5 to 7 are the triplet cuts.
  if (NumTypes > FirstTripletType) begin : g_triplet
    // verilator lint_off UNUSEDSIGNAL
    // the rows of the pair types and the radii of the inner layers are not read
    logic [1:0][NumLayers-1:0][  RadiusW-1:0] radius;
    logic [1:0][ NumTypes-1:0][  WindowW-1:0] trip_dphi;
    logic [1:0][ NumTypes-1:0][  WindowW-1:0] trip_dz;
    logic [1:0][ NumTypes-1:0][     CutW-1:0] d0_max;
    logic [1:0][ NumTypes-1:0][TripGainW-1:0] d0_gain;
    logic [1:0][ NumTypes-1:0][TripGainW-1:0] rinv_corr;
    logic [1:0][ NumTypes-1:0][TripGainW-1:0] phi0_corr;
    // verilator lint_on UNUSEDSIGNAL

    gct_table_copy #(
        .Table  (TBL_RADIUS),
        .Rows   (NumLayers),
        .Width  (RadiusW),
        .Default(gct_const_pkg::DefaultConsts.radius)
    ) u_radius (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_q),
        .bank_i    (1'b0),
        .banks_o   (radius),
        .table_o   ()
    );

    gct_table_copy #(
        .Table   (TBL_CUTS),
        .Rows    (NumTypes),
        .Width   (WindowW),
        .FirstCol(5),
        .Default (gct_const_pkg::DefaultTripConsts.trip_dphi[NumTypes-1:0])
    ) u_trip_dphi (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_q),
        .bank_i    (1'b0),
        .banks_o   (trip_dphi),
        .table_o   ()
    );

    gct_table_copy #(
        .Table   (TBL_CUTS),
        .Rows    (NumTypes),
        .Width   (WindowW),
        .FirstCol(6),
        .Default (gct_const_pkg::DefaultTripConsts.trip_dz[NumTypes-1:0])
    ) u_trip_dz (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_q),
        .bank_i    (1'b0),
        .banks_o   (trip_dz),
        .table_o   ()
    );

    gct_table_copy #(
        .Table   (TBL_CUTS),
        .Rows    (NumTypes),
        .Width   (CutW),
        .FirstCol(7),
        .Default (gct_const_pkg::DefaultTripConsts.d0_max[NumTypes-1:0])
    ) u_d0_max (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_q),
        .bank_i    (1'b0),
        .banks_o   (d0_max),
        .table_o   ()
    );

    gct_table_copy #(
        .Table   (TBL_TRIP_GAIN),
        .Rows    (NumTypes),
        .Width   (TripGainW),
        .FirstCol(0),
        .Default (gct_const_pkg::DefaultTripConsts.d0_gain[NumTypes-1:0])
    ) u_d0_gain (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_q),
        .bank_i    (1'b0),
        .banks_o   (d0_gain),
        .table_o   ()
    );

    gct_table_copy #(
        .Table   (TBL_TRIP_GAIN),
        .Rows    (NumTypes),
        .Width   (TripGainW),
        .FirstCol(1),
        .Default (gct_const_pkg::DefaultTripConsts.rinv_corr[NumTypes-1:0])
    ) u_rinv_corr (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_q),
        .bank_i    (1'b0),
        .banks_o   (rinv_corr),
        .table_o   ()
    );

    gct_table_copy #(
        .Table   (TBL_TRIP_GAIN),
        .Rows    (NumTypes),
        .Width   (TripGainW),
        .FirstCol(2),
        .Default (gct_const_pkg::DefaultTripConsts.phi0_corr[NumTypes-1:0])
    ) u_phi0_corr (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_q),
        .bank_i    (1'b0),
        .banks_o   (phi0_corr),
        .table_o   ()
    );

    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      for (genvar s = FirstTripletType; s < NumTypes; s++) begin : g_type
        localparam int unsigned Engine = r * NumTypes + s;
        localparam seed_layers_t Layers = SeedLayers[s];
        localparam int unsigned InnerMem = seed_memory(r, Layers.inner, Layers.half);
        localparam int unsigned OuterMem = seed_memory(r, Layers.outer, Layers.half);
        localparam int unsigned ThirdMem = seed_memory(r, Layers.third, Layers.half);

        trip_cuts_t [1:0]              trip_cuts;
        trip_gain_t [1:0]              trip_gain;
        logic       [1:0][RadiusW-1:0] third_radius;

        for (genvar b = 0; b < 2; b++) begin : g_bank
          assign trip_cuts[b] = '{
                  trip_dphi: trip_dphi[b][s],
                  trip_dz: trip_dz[b][s],
                  d0_max: d0_max[b][s]
              };
          assign trip_gain[b] = '{
                  d0_gain: d0_gain[b][s],
                  rinv_corr: rinv_corr[b][s],
                  phi0_corr: phi0_corr[b][s]
              };
          assign third_radius[b] = radius[b][Layers.third];
        end

        gct_seed_triplet #(
            .SeedType(s)
        ) u_engine (
            .clk_i       (clk_i),
            .rst_ni      (rst_ni),
            .start_i     (start),
            .bank_i      (win_seed_i.desc.bank),
            .page_i      (win_seed_i.desc.number[0]),
            .cuts_i      (cuts[s]),
            .trip_cuts_i (trip_cuts),
            .trip_gain_i (trip_gain),
            .radius_i    (third_radius),
            .const_wr_i  (const_wr_q),
            .inner_i     (stream_i[InnerMem]),
            .outer_i     (stream_i[OuterMem]),
            .third_i     (stream_i[ThirdMem]),
            .wr_valid_o  (wr_valid[Engine]),
            .wr_page_o   (wr_page[Engine]),
            .wr_index_o  (wr_index[Engine]),
            .wr_seed_o   (wr_seed[Engine]),
            .done_o      (done[Engine]),
            .pair_trunc_o(pair_trunc[Engine]),
            .sbuf_trunc_o(sbuf_trunc[Engine])
        );
      end
    end
  end

  for (genvar p = 0; p < SeedPages; p++) begin : g_count_page
    for (genvar r = 0; r < NumRegions; r++) begin : g_count_region
      for (genvar s = 0; s < NumTypes; s++) begin : g_count_type
        assign sb_count_o[p][r][s] = count_q[p][r*NumTypes+s];
      end
    end
  end

  // report
  // Every engine hands over its counts when it is done. The triplet engines finish their drain
  // in the next window, so with them the report waits for their done.
  localparam int unsigned LastDone = (NumTypes > FirstTripletType) ? FirstTripletType : 0;

  logic              rpt_valid_q;
  logic [  EvtW-1:0] rpt_event_q;
  logic [TruncW-1:0] rpt_pair_trunc_q[NumEngines];
  logic [TruncW-1:0] rpt_sbuf_trunc_q[NumEngines];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q <= 1'b0;
      rpt_event_q <= '0;
      for (int e = 0; e < NumEngines; e++) begin
        rpt_pair_trunc_q[e] <= '0;
        rpt_sbuf_trunc_q[e] <= '0;
      end
    end else begin
      rpt_valid_q <= done[LastDone];
      if (done[0]) begin
        rpt_event_q <= event_q;
      end
      for (int e = 0; e < NumEngines; e++) begin
        if (done[e]) begin
          rpt_pair_trunc_q[e] <= pair_trunc[e];
          rpt_sbuf_trunc_q[e] <= sbuf_trunc[e];
        end
      end
    end
  end

  assign rpt_valid_o = rpt_valid_q;
  assign rpt_event_o = rpt_event_q;

  for (genvar r = 0; r < NumRegions; r++) begin : g_rpt_region
    for (genvar s = 0; s < NumTypes; s++) begin : g_rpt_type
      assign rpt_pair_trunc_o[r][s] = rpt_pair_trunc_q[r*NumTypes+s];
      assign rpt_sbuf_trunc_o[r][s] = rpt_sbuf_trunc_q[r*NumTypes+s];
    end
  end

  // read ports
  for (genvar g = 0; g < GrantsPerCycle; g++) begin : g_read
    seed_rec_t bank_data[SeedsPerPass];
    seed_rec_t data_q   [SeedsPerPass];

    always_comb begin
      for (int m = 0; m < SeedsPerPass; m++) begin
        bank_data[m] = view[g][m][read_engine_q[g]];
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_valid_q[g]) begin
        for (int k = 0; k < SeedsPerPass; k++) begin
          data_q[k] <= bank_data[BankW'(read_index_q[g][BankW-1:0]+BankW'(k))];
        end
      end
    end

    for (genvar k = 0; k < SeedsPerPass; k++) begin : g_word
      assign sb_rd_data_o[g][k] = data_q[k];
    end

    `GCT_ASSERT(
        read_in_range,
        sb_rd_i[g].valid |-> 32'(sb_rd_i[g].region) < NumRegions && 32'(sb_rd_i[g].tidx) < NumTypes)
  end

  `GCT_ASSERT_INIT(rows_fit_index, Rows == 2 ** IndexRowW)
  `GCT_ASSERT_INIT(record_of_build, ($bits(seed_rec_t) == $bits(seed3_t)
                   ) == (NumTypes > FirstTripletType))

`ifndef SYNTHESIS
  // cycles since the window start of each page, held once the match window takes the counts
  localparam int unsigned MatchStart = WinMatch - WinSeed;
  localparam int unsigned AgeW = $clog2(MatchStart + 1);

  logic [AgeW-1:0] page_age_q[SeedPages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < SeedPages; p++) begin
        page_age_q[p] <= AgeW'(MatchStart);
      end
    end else begin
      for (int p = 0; p < SeedPages; p++) begin
        if (start && win_seed_i.desc.number[0] == 1'(p)) begin
          page_age_q[p] <= AgeW'(1);
        end else if (page_age_q[p] != AgeW'(MatchStart)) begin
          page_age_q[p] <= page_age_q[p] + 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < NumEngines; e++) begin : g_check
    `GCT_ASSERT(engines_in_step,
                done[e] == done[SeedLayers[e%NumTypes].triplet?FirstTripletType : 0])
    `GCT_ASSERT(count_in_range,
                count_q[0][e] <= (SeedIdxW + 1)'(SeedsPerEngine)
                                && count_q[1][e] <= (SeedIdxW + 1)'(SeedsPerEngine))
    `GCT_ASSERT(write_before_match, wr_valid[e] |-> page_age_q[wr_page[e]] < AgeW'(MatchStart))
  end
`endif

  // z0 cut defaults, the triplet rows from the triplet set
  function automatic logic [NumTypes-1:0][CutW-1:0] z0_default();
    logic [NumTypes-1:0][CutW-1:0] value;
    for (int s = 0; s < NumTypes; s++) begin
      value[s] = SeedLayers[s].triplet ? gct_const_pkg::DefaultTripConsts.z0_max[s]
                                       : gct_const_pkg::DefaultConsts.z0_max[s];
    end
    return value;
  endfunction

endmodule
