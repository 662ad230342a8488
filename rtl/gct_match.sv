`include "gct_assert.svh"

module gct_match
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit is built at reduced sizes from the same parameters
    parameter int unsigned NumRegions = 8,
    parameter int unsigned NumTypes = NumSeedTypes,
    parameter int unsigned NumMatchEngines = 16,
    // verilator lint_on VARHIDDEN
    parameter type seed_rec_t = seed_t,
    parameter type cand_rec_t = cand_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // the unit reads the number, bank and valid bit of the descriptor
    input win_t win_match_i,
    // verilator lint_on UNUSEDSIGNAL
    input const_wr_t const_wr_i,
    input mem_stream_t stream_i[NumRegions*MemsPerRegion],
    input logic [SeedIdxW:0] sb_count_i[SeedPages][NumRegions][NumTypes],
    output seed_rd_t sb_rd_o[GrantsPerCycle],
    input seed_rec_t sb_rd_data_i[GrantsPerCycle][SeedsPerPass],
    input cand_rd_t cb_rd_i[NumRegions],
    output cand_rec_t [SeedsPerPass-1:0] cb_rd_data_o[NumRegions],
    output logic rpt_valid_o,
    output logic [EvtW-1:0] rpt_event_o,
    output logic [SeedIdxW:0] rpt_trunc_o[NumRegions][NumTypes],
    output logic [GrantW-1:0] rpt_grants_o[NumTypes]
);

  localparam int unsigned EngineW = (NumMatchEngines > 1) ? $clog2(NumMatchEngines) : 1;
  localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass);

  // event of the current window
  logic            start;
  logic            page;
  logic            bank;
  logic [EvtW-1:0] event_q;

  assign start = win_match_i.start && win_match_i.desc.valid;
  assign page  = win_match_i.desc.number[0];
  assign bank  = win_match_i.desc.bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else if (start) begin
      event_q <= win_match_i.desc.number;
    end
  end

  // tables of both banks
  localparam int unsigned LayerIdxW = $clog2(NumLayers);
  localparam bit Triplets = NumTypes > FirstTripletType;
  localparam const_bank_t Defaults = gct_const_pkg::default_consts(NumTypes);

  function automatic logic [NumRegions-1:0][NumTypes-1:0][MatchQuotaW-1:0] default_quota();
    logic [NumRegions-1:0][NumTypes-1:0][MatchQuotaW-1:0] quota;
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        quota[r][s] = Defaults.match_quota[r][s];
      end
    end
    return quota;
  endfunction

  logic [NumLayers-1:0][RadiusW-1:0] radius_table;
  logic [NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_phi_table;
  logic [NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_z_table;
  logic [NumRegions-1:0][NumTypes-1:0][MatchQuotaW-1:0] quota_table;
  logic [NumTypes-1:0][WeightW-1:0] weight_table;
  logic [2:0] min_layers;

  gct_table_copy #(
      .Table  (TBL_RADIUS),
      .Rows   (NumLayers),
      .Width  (RadiusW),
      .RowBits(LayerIdxW),
      .ColBits(0),
      .Default(Defaults.radius)
  ) u_radius (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank),
      .banks_o   (),
      .table_o   (radius_table)
  );

  gct_table_copy #(
      .Table  (TBL_MIN_LAYERS),
      .Width  (3),
      .RowBits(0),
      .ColBits(0),
      .Default(Defaults.min_layers)
  ) u_min_layers (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank),
      .banks_o   (),
      .table_o   (min_layers)
  );

  gct_table_copy #(
      .Table  (TBL_WIN_PHI),
      .Rows   (NumTypes),
      .Cols   (NumLayers),
      .Width  (WindowW),
      .ColBits(LayerIdxW),
      .Default(Defaults.win_phi[NumTypes-1:0])
  ) u_win_phi (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank),
      .banks_o   (),
      .table_o   (win_phi_table)
  );

  gct_table_copy #(
      .Table  (TBL_WIN_Z),
      .Rows   (NumTypes),
      .Cols   (NumLayers),
      .Width  (WindowW),
      .ColBits(LayerIdxW),
      .Default(Defaults.win_z[NumTypes-1:0])
  ) u_win_z (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank),
      .banks_o   (),
      .table_o   (win_z_table)
  );

  gct_table_copy #(
      .Table  (TBL_MATCH_QUOTA),
      .Rows   (NumRegions),
      .Cols   (NumTypes),
      .Width  (MatchQuotaW),
      .Default(default_quota())
  ) u_quota (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank),
      .banks_o   (),
      .table_o   (quota_table)
  );

  gct_table_copy #(
      .Table  (TBL_WEIGHT),
      .Rows   (NumTypes),
      .Width  (WeightW),
      .ColBits(0),
      .Default(Defaults.weight[NumTypes-1:0])
  ) u_weight (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (bank),
      .banks_o   (),
      .table_o   (weight_table)
  );

  // d0 slopes of the displaced build, held for the window
  logic [NumLayers-1:0][D0ProjW-1:0] d0_proj_q;

  if (Triplets) begin : g_d0_proj
    logic [NumLayers-1:0][D0ProjW-1:0] d0_proj_table;

    gct_table_copy #(
        .Table  (TBL_D0_PROJ),
        .Rows   (NumLayers),
        .Width  (D0ProjW),
        .RowBits(LayerIdxW),
        .ColBits(0),
        .Default(gct_const_pkg::DisplacedD0Proj)
    ) u_d0_proj (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_i),
        .bank_i    (bank),
        .banks_o   (),
        .table_o   (d0_proj_table)
    );

    always_ff @(posedge clk_i) begin
      if (start) begin
        d0_proj_q <= d0_proj_table;
      end
    end
  end else begin : g_no_d0_proj
    assign d0_proj_q = '0;
  end

  // constants of the event, held for the window
  logic [NumLayers-1:0][  RadiusW-1:0]              radius_q;
  logic [ NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_phi_q;
  logic [ NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_z_q;
  logic [          2:0]                             min_layers_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_layers_q <= '0;
    end else if (start) begin
      min_layers_q <= min_layers;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      radius_q <= radius_table;
      for (int s = 0; s < NumTypes; s++) begin
        win_phi_q[s] <= win_phi_table[s];
        win_z_q[s]   <= win_z_table[s];
      end
    end
  end

  // arbiter
  logic [ SeedIdxW:0]    count  [NumRegions][NumTypes];
  logic [  WeightW-1:0]  weight [NumTypes];
  logic [MatchQuotaW-1:0] quota [NumRegions][NumTypes];
  logic [  EngineW-1:0]  grant_engine[GrantsPerCycle];
  logic [SeedsPerPass-1:0] grant_seeds[GrantsPerCycle];

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        count[r][s] = sb_count_i[page][r][s];
        quota[r][s] = quota_table[r][s];
      end
    end
    for (int s = 0; s < NumTypes; s++) begin
      weight[s] = weight_table[s];
    end
  end

  gct_match_arb #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .NumMatchEngines(NumMatchEngines)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .page_i        (page),
      .bank_i        (bank),
      .count_i       (count),
      .weight_i      (weight),
      .quota_i       (quota),
      .grant_o       (sb_rd_o),
      .grant_engine_o(grant_engine),
      .grant_seeds_o (grant_seeds),
      .done_o        (rpt_valid_o),
      .trunc_o       (rpt_trunc_o),
      .grants_o      (rpt_grants_o)
  );

  assign rpt_event_o = event_q;

  // match engines
  logic                     wr_valid [GrantsPerCycle];
  logic                     wr_page  [GrantsPerCycle];
  logic  [     RegionW-1:0] wr_region[GrantsPerCycle];
  logic  [       TypeW-1:0] wr_stype [GrantsPerCycle];
  logic  [       PassW-1:0] wr_pass  [GrantsPerCycle];
  logic  [SeedsPerPass-1:0] wr_seeds [GrantsPerCycle];
  cand_rec_t [SeedsPerPass-1:0] wr_cand [GrantsPerCycle];

  gct_match_array #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .NumMatchEngines(NumMatchEngines),
      .seed_rec_t     (seed_rec_t),
      .cand_rec_t     (cand_rec_t)
  ) u_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_i       (sb_rd_o),
      .grant_engine_i(grant_engine),
      .grant_seeds_i (grant_seeds),
      .seed_i        (sb_rd_data_i),
      .stream_i      (stream_i),
      .radius_i      (radius_q),
      .d0_proj_i     (d0_proj_q),
      .win_phi_i     (win_phi_q),
      .win_z_i       (win_z_q),
      .min_layers_i  (min_layers_q),
      .wr_valid_o    (wr_valid),
      .wr_page_o     (wr_page),
      .wr_region_o   (wr_region),
      .wr_stype_o    (wr_stype),
      .wr_pass_o     (wr_pass),
      .wr_seeds_o    (wr_seeds),
      .wr_cand_o     (wr_cand)
  );

  // candidate buffers
  gct_cand_buf #(
      .NumRegions(NumRegions),
      .NumTypes  (NumTypes),
      .cand_rec_t(cand_rec_t)
  ) u_cand_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start),
      .clear_page_i(page),
      .wr_valid_i  (wr_valid),
      .wr_region_i (wr_region),
      .wr_page_i   (wr_page),
      .wr_stype_i  (wr_stype),
      .wr_pass_i   (wr_pass),
      .wr_seeds_i  (wr_seeds),
      .wr_cand_i   (wr_cand),
      .rd_i        (cb_rd_i),
      .rd_data_o   (cb_rd_data_o)
  );

  `GCT_ASSERT(start_has_event, win_match_i.start |-> win_match_i.desc.valid)

endmodule
