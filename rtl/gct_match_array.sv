`include "gct_assert.svh"

module gct_match_array
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the engine array is built at reduced sizes from the same parameters
    parameter int unsigned NumRegions = 8,
    parameter int unsigned NumTypes = NumSeedTypes,
    parameter int unsigned NumMatchEngines = 16,
    // verilator lint_on VARHIDDEN
    parameter type seed_rec_t = seed_t,
    parameter type cand_rec_t = cand_t,
    localparam int unsigned EngineW = (NumMatchEngines > 1) ? $clog2(NumMatchEngines) : 1,
    localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // grants and their seeds
    input seed_rd_t                    grant_i       [GrantsPerCycle],
    input logic     [     EngineW-1:0] grant_engine_i[GrantsPerCycle],
    input logic     [SeedsPerPass-1:0] grant_seeds_i [GrantsPerCycle],
    input seed_rec_t                   seed_i        [GrantsPerCycle][SeedsPerPass],

    input mem_stream_t stream_i[NumRegions*MemsPerRegion],

    // event constants
    input logic [NumLayers-1:0][  RadiusW-1:0]              radius_i,
    // verilator lint_off UNUSEDSIGNAL
    // pair types alone never project d0
    input logic [NumLayers-1:0][  D0ProjW-1:0]              d0_proj_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [ NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_phi_i,
    input logic [ NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_z_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [          2:0]                             min_layers_i,

    // candidate writes, one per finished pass
    output logic                     wr_valid_o [GrantsPerCycle],
    output logic                     wr_page_o  [GrantsPerCycle],
    output logic  [     RegionW-1:0] wr_region_o[GrantsPerCycle],
    output logic  [       TypeW-1:0] wr_stype_o [GrantsPerCycle],
    output logic  [       PassW-1:0] wr_pass_o  [GrantsPerCycle],
    output logic  [SeedsPerPass-1:0] wr_seeds_o [GrantsPerCycle],
    output cand_rec_t [SeedsPerPass-1:0] wr_cand_o  [GrantsPerCycle]
);

  // the records of the build, seeds taken in as seed3_t and candidates built as cand5_t
  localparam bit WideSeed = $bits(seed_rec_t) == $bits(seed3_t);
  localparam bit WideCand = $bits(cand_rec_t) == $bits(cand5_t);

  // projection layers of the built seed types
  function automatic logic [NumLayers-1:0] proj_union();
    logic [NumLayers-1:0] layers;
    layers = '0;
    for (int s = 0; s < NumTypes; s++) begin
      layers |= SeedLayers[s].proj;
    end
    return layers;
  endfunction

  localparam logic [NumLayers-1:0] ProjLayers = proj_union();
  localparam int unsigned NumProj = $countones(ProjLayers);

  function automatic logic [NumProj-1:0][LayerW-1:0] proj_list();
    logic [NumProj-1:0][LayerW-1:0] list;
    int unsigned n;
    list = '0;
    n = 0;
    for (int l = 0; l < NumLayers; l++) begin
      if (ProjLayers[l]) begin
        list[n] = LayerW'(l);
        n++;
      end
    end
    return list;
  endfunction

  localparam logic [NumProj-1:0][LayerW-1:0] ProjList = proj_list();

  logic [ NumProj-1:0][RadiusW-1:0]              proj_radius;
  logic [ NumProj-1:0][D0ProjW-1:0]              proj_d0;
  logic [NumTypes-1:0][NumProj-1:0][WindowW-1:0] proj_win_phi;
  logic [NumTypes-1:0][NumProj-1:0][WindowW-1:0] proj_win_z;

  for (genvar i = 0; i < NumProj; i++) begin : g_layer
    assign proj_radius[i] = radius_i[ProjList[i]];
    assign proj_d0[i]     = d0_proj_i[ProjList[i]];
    for (genvar s = 0; s < NumTypes; s++) begin : g_type
      assign proj_win_phi[s][i] = win_phi_i[s][ProjList[i]];
      assign proj_win_z[s][i]   = win_z_i[s][ProjList[i]];
    end
  end

  // projection, one unit per grant port
  logic                                            load           [GrantsPerCycle];
  logic  [     EngineW-1:0]                        load_engine    [GrantsPerCycle];
  logic                                            load_page      [GrantsPerCycle];
  logic  [     RegionW-1:0]                        load_region    [GrantsPerCycle];
  logic  [       TypeW-1:0]                        load_stype     [GrantsPerCycle];
  logic  [       PassW-1:0]                        load_pass      [GrantsPerCycle];
  logic  [SeedsPerPass-1:0]                        load_seeds     [GrantsPerCycle];
  seed3_t [SeedsPerPass-1:0]                       load_seed      [GrantsPerCycle];
  logic  [SeedsPerPass-1:0][NumProj-1:0][ParW-1:0] load_phi       [GrantsPerCycle];
  logic  [SeedsPerPass-1:0][NumProj-1:0][ParW-1:0] load_z         [GrantsPerCycle];
  logic  [     NumProj-1:0][WindowW-1:0]           load_win_phi   [GrantsPerCycle];
  logic  [     NumProj-1:0][WindowW-1:0]           load_win_z     [GrantsPerCycle];
  logic  [             2:0]                        load_min_layers[GrantsPerCycle];

  for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_port
    seed3_t [SeedsPerPass-1:0] seeds;

    for (genvar k = 0; k < SeedsPerPass; k++) begin : g_seed
      if (WideSeed) begin : g_wide
        assign seeds[k] = seed_i[p][k];
      end else begin : g_narrow
        seed_t narrow;

        assign narrow   = seed_i[p][k];
        assign seeds[k] = seed3_of(narrow);
      end
    end

    gct_match_proj #(
        .NumTypes(NumTypes),
        .EngineW (EngineW),
        .NumProj (NumProj)
    ) u_proj (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .grant_i          (grant_i[p]),
        .grant_engine_i   (grant_engine_i[p]),
        .grant_seeds_i    (grant_seeds_i[p]),
        .seed_i           (seeds),
        .radius_i         (proj_radius),
        .d0_proj_i        (proj_d0),
        .win_phi_i        (proj_win_phi),
        .win_z_i          (proj_win_z),
        .min_layers_i     (min_layers_i),
        .load_o           (load[p]),
        .load_engine_o    (load_engine[p]),
        .load_page_o      (load_page[p]),
        .load_region_o    (load_region[p]),
        .load_stype_o     (load_stype[p]),
        .load_pass_o      (load_pass[p]),
        .load_seeds_o     (load_seeds[p]),
        .load_seed_o      (load_seed[p]),
        .load_phi_o       (load_phi[p]),
        .load_z_o         (load_z[p]),
        .load_win_phi_o   (load_win_phi[p]),
        .load_win_z_o     (load_win_z[p]),
        .load_min_layers_o(load_min_layers[p])
    );

    `GCT_ASSERT(engine_on_its_port,
                grant_i[p].valid |-> NumMatchEngines == 1 || 32'(grant_engine_i[p][0]) == p)
  end

  // engines, each fed by the port of its parity
  logic                     done       [NumMatchEngines];
  logic                     done_page  [NumMatchEngines];
  logic  [     RegionW-1:0] done_region[NumMatchEngines];
  logic  [       TypeW-1:0] done_stype [NumMatchEngines];
  logic  [       PassW-1:0] done_pass  [NumMatchEngines];
  logic  [SeedsPerPass-1:0] done_seeds [NumMatchEngines];
  cand5_t [SeedsPerPass-1:0] done_cand [NumMatchEngines];

  for (genvar e = 0; e < NumMatchEngines; e++) begin : g_engine
    localparam int unsigned Port = e % GrantsPerCycle;

    gct_match_engine #(
        .NumRegions(NumRegions),
        .NumTypes  (NumTypes),
        .NumProj   (NumProj),
        .ProjList  (ProjList)
    ) u_engine (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .load_i         (load[Port] && load_engine[Port] == EngineW'(e)),
        .ld_page_i      (load_page[Port]),
        .ld_region_i    (load_region[Port]),
        .ld_stype_i     (load_stype[Port]),
        .ld_pass_i      (load_pass[Port]),
        .ld_seeds_i     (load_seeds[Port]),
        .ld_seed_i      (load_seed[Port]),
        .ld_phi_i       (load_phi[Port]),
        .ld_z_i         (load_z[Port]),
        .ld_win_phi_i   (load_win_phi[Port]),
        .ld_win_z_i     (load_win_z[Port]),
        .ld_min_layers_i(load_min_layers[Port]),
        .stream_i       (stream_i),
        .done_o         (done[e]),
        .done_page_o    (done_page[e]),
        .done_region_o  (done_region[e]),
        .done_stype_o   (done_stype[e]),
        .done_pass_o    (done_pass[e]),
        .done_seeds_o   (done_seeds[e]),
        .done_cand_o    (done_cand[e])
    );
  end

  // result buses, one per engine parity
  for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_bus
    logic                     valid_d;
    logic                     page_d;
    logic  [     RegionW-1:0] region_d;
    logic  [       TypeW-1:0] stype_d;
    logic  [       PassW-1:0] pass_d;
    logic  [SeedsPerPass-1:0] seeds_d;
    cand5_t [SeedsPerPass-1:0] cand_d;

    always_comb begin
      valid_d  = 1'b0;
      page_d   = 1'b0;
      region_d = '0;
      stype_d  = '0;
      pass_d   = '0;
      seeds_d  = '0;
      cand_d   = '0;
      for (int e = p; e < NumMatchEngines; e += GrantsPerCycle) begin
        valid_d  = valid_d | done[e];
        page_d   = page_d | (done[e] & done_page[e]);
        region_d = region_d | ({RegionW{done[e]}} & done_region[e]);
        stype_d  = stype_d | ({TypeW{done[e]}} & done_stype[e]);
        pass_d   = pass_d | ({PassW{done[e]}} & done_pass[e]);
        seeds_d  = seeds_d | ({SeedsPerPass{done[e]}} & done_seeds[e]);
        cand_d   = cand_d | ({$bits(cand_d) {done[e]}} & done_cand[e]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_valid_o[p]  <= 1'b0;
        wr_page_o[p]   <= 1'b0;
        wr_region_o[p] <= '0;
        wr_stype_o[p]  <= '0;
        wr_pass_o[p]   <= '0;
        wr_seeds_o[p]  <= '0;
      end else begin
        wr_valid_o[p] <= valid_d;
        if (valid_d) begin
          wr_page_o[p]   <= page_d;
          wr_region_o[p] <= region_d;
          wr_stype_o[p]  <= stype_d;
          wr_pass_o[p]   <= pass_d;
          wr_seeds_o[p]  <= seeds_d;
        end
      end
    end

    // registered in the record of the build
    for (genvar k = 0; k < SeedsPerPass; k++) begin : g_cand
      cand_rec_t cand_rec;

      if (WideCand) begin : g_wide
        assign cand_rec = cand_d[k];
      end else begin : g_narrow
        assign cand_rec = cand_of(cand_d[k]);
      end

      always_ff @(posedge clk_i) begin
        if (valid_d) begin
          wr_cand_o[p][k] <= cand_rec;
        end
      end
    end
  end

  // at most one engine of each parity finishes in a cycle
  logic [NumMatchEngines-1:0] done_all;

  for (genvar e = 0; e < NumMatchEngines; e++) begin : g_done
    assign done_all[e] = done[e];
  end

  for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_check
    logic [NumMatchEngines-1:0] parity_mask;

    for (genvar e = 0; e < NumMatchEngines; e++) begin : g_mask
      assign parity_mask[e] = (e % GrantsPerCycle) == p;
    end

    `GCT_ASSERT(one_done_per_parity, $onehot0(done_all & parity_mask))
  end

  `GCT_ASSERT_INIT(records_of_build,
                   WideSeed == (NumTypes > FirstTripletType) && WideCand == WideSeed)
  `GCT_ASSERT_INIT(
      engines_power_of_two,
      NumMatchEngines >= 1 && NumMatchEngines <= gct_pkg::NumMatchEngines && (NumMatchEngines & (NumMatchEngines - 1)) == 0)

endmodule
