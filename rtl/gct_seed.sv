`include "gct_assert.svh"

module gct_seed
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the array size is a parameter so that the array can be built at reduced sizes
    parameter int unsigned NumRegions = 8,
    // verilator lint_on VARHIDDEN
    parameter int unsigned NumTypes   = NumSeedTypes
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
    output seed_t sb_rd_data_o[GrantsPerCycle][SeedsPerPass],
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
  // The engines select the bank themselves, so both banks are passed on. Every column number
  // past the rinv cut writes the z0 cut.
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
      .OpenCol (1'b1),
      .Default (gct_const_pkg::DefaultConsts.z0_max[NumTypes-1:0])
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
  logic                  read_valid_q [GrantsPerCycle];
  logic  [  EngineW-1:0] read_engine_q[GrantsPerCycle];
  logic                  read_page_q  [GrantsPerCycle];
  logic  [ SeedIdxW-1:0] read_index_q [GrantsPerCycle];
  logic  [IndexRowW-1:0] read_row     [GrantsPerCycle] [SeedsPerPass];
  seed_t                 view         [GrantsPerCycle] [SeedsPerPass] [NumEngines];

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
  logic                 wr_valid  [NumEngines];
  logic  [SeedIdxW-1:0] wr_index  [NumEngines];
  seed_t                wr_seed   [NumEngines];
  logic                 done      [NumEngines];
  logic  [  TruncW-1:0] pair_trunc[NumEngines];
  logic  [  TruncW-1:0] sbuf_trunc[NumEngines];

  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    for (genvar s = 0; s < NumTypes; s++) begin : g_type
      localparam int unsigned Engine = r * NumTypes + s;
      localparam seed_layers_t Layers = SeedLayers[s];
      localparam int unsigned InnerMem = r * MemsPerRegion + 32'(mem_of_layer(
          Layers.inner, Layers.half == HalfPlus
      ));
      localparam int unsigned OuterMem = r * MemsPerRegion + 32'(mem_of_layer(
          Layers.outer, Layers.half == HalfPlus
      ));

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
          .wr_seed_o   (wr_seed[Engine]),
          .done_o      (done[Engine]),
          .pair_trunc_o(pair_trunc[Engine]),
          .sbuf_trunc_o(sbuf_trunc[Engine])
      );

      // seed buffer of the engine, seed number i in bank i mod 4
      seed_t buffer_q[SeedPages][SeedsPerPass][Rows];

      always_ff @(posedge clk_i) begin
        if (wr_valid[Engine]) begin
          buffer_q[page_q][wr_index[Engine][BankW-1:0]][wr_index[Engine][SeedIdxW-1:BankW]] <=
              wr_seed[Engine];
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
          count_q[page_q][e] <= {1'b0, wr_index[e]} + 1'b1;
        end
        if (win_seed_i.start) begin
          count_q[win_seed_i.desc.number[0]][e] <= '0;
        end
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
      rpt_valid_q <= done[0];
      if (done[0]) begin
        rpt_event_q <= event_q;
        for (int e = 0; e < NumEngines; e++) begin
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
    seed_t bank_data[SeedsPerPass];
    seed_t data_q   [SeedsPerPass];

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

  for (genvar e = 0; e < NumEngines; e++) begin : g_check
    `GCT_ASSERT(engines_in_step, done[e] == done[0])
    `GCT_ASSERT(count_in_range,
                count_q[0][e] <= (SeedIdxW + 1)'(SeedsPerEngine)
                                && count_q[1][e] <= (SeedIdxW + 1)'(SeedsPerEngine))
  end

endmodule
