`include "gct_assert.svh"

module gct_match_proj
  import gct_pkg::*;
#(
    parameter int unsigned NumTypes = NumSeedTypes,
    parameter int unsigned EngineW = 4,
    parameter int unsigned NumProj = NumLayers,
    localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input seed_rd_t                    grant_i,
    input logic     [     EngineW-1:0] grant_engine_i,
    input logic     [SeedsPerPass-1:0] grant_seeds_i,
    input seed3_t   [SeedsPerPass-1:0] seed_i,

    // event constants
    input logic [ NumProj-1:0][RadiusW-1:0]              radius_i,
    // verilator lint_off UNUSEDSIGNAL
    // pair types alone never project d0
    input logic [ NumProj-1:0][D0ProjW-1:0]              d0_proj_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumTypes-1:0][NumProj-1:0][WindowW-1:0] win_phi_i,
    input logic [NumTypes-1:0][NumProj-1:0][WindowW-1:0] win_z_i,
    input logic [         2:0]                           min_layers_i,

    // engine load
    output logic                                            load_o,
    output logic  [     EngineW-1:0]                        load_engine_o,
    output logic                                            load_page_o,
    output logic  [     RegionW-1:0]                        load_region_o,
    output logic  [       TypeW-1:0]                        load_stype_o,
    output logic  [       PassW-1:0]                        load_pass_o,
    output logic  [SeedsPerPass-1:0]                        load_seeds_o,
    output seed3_t [SeedsPerPass-1:0]                       load_seed_o,
    output logic  [SeedsPerPass-1:0][NumProj-1:0][ParW-1:0] load_phi_o,
    output logic  [SeedsPerPass-1:0][NumProj-1:0][ParW-1:0] load_z_o,
    output logic  [     NumProj-1:0][WindowW-1:0]           load_win_phi_o,
    output logic  [     NumProj-1:0][WindowW-1:0]           load_win_z_o,
    output logic  [             2:0]                        load_min_layers_o
);

  localparam int unsigned Stages = ReadLatency + 2;
  localparam int unsigned ProdW = ParW + RadiusW + 1;
  localparam int unsigned PhiShift = 12;
  localparam int unsigned ZShift = 9;
  localparam int unsigned SumW = ProdW - ZShift + 1;
  localparam bit Triplets = NumTypes > FirstTripletType;
  localparam int unsigned D0ProdW = D0W + D0ProjW + 1;
  localparam int unsigned D0Shift = 16;
  localparam logic signed [SumW-1:0] ParMax = SumW'(2 ** (ParW - 1) - 1);
  localparam logic signed [SumW-1:0] ParMin = -SumW'(2 ** (ParW - 1));

  // one return at the end, because Verilator 5.052 loses the coverage count of an if arm
  // that ends in a return
  function automatic logic signed [ParW-1:0] sat_par(logic signed [SumW-1:0] value);
    logic signed [ParW-1:0] result;
    if (value > ParMax) begin
      result = ParW'(ParMax);
    end else if (value < ParMin) begin
      result = ParW'(ParMin);
    end else begin
      result = ParW'(value);
    end
    return result;
  endfunction

  // grant fields wait for the seed read
  logic                    valid_q [Stages];
  logic [     EngineW-1:0] engine_q[Stages];
  logic                    page_q  [Stages];
  logic [     RegionW-1:0] region_q[Stages];
  logic [       TypeW-1:0] stype_q [Stages];
  logic [       PassW-1:0] pass_q  [Stages];
  logic [SeedsPerPass-1:0] seeds_q [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Stages; i++) begin
        valid_q[i]  <= 1'b0;
        engine_q[i] <= '0;
        page_q[i]   <= 1'b0;
        region_q[i] <= '0;
        stype_q[i]  <= '0;
        pass_q[i]   <= '0;
        seeds_q[i]  <= '0;
      end
    end else begin
      valid_q[0]  <= grant_i.valid;
      engine_q[0] <= grant_engine_i;
      page_q[0]   <= grant_i.page;
      region_q[0] <= grant_i.region;
      stype_q[0]  <= grant_i.tidx;
      pass_q[0]   <= grant_i.index[SeedIdxW-1-:PassW];
      seeds_q[0]  <= grant_seeds_i;
      for (int i = 1; i < Stages; i++) begin
        valid_q[i]  <= valid_q[i-1];
        engine_q[i] <= engine_q[i-1];
        page_q[i]   <= page_q[i-1];
        region_q[i] <= region_q[i-1];
        stype_q[i]  <= stype_q[i-1];
        pass_q[i]   <= pass_q[i-1];
        seeds_q[i]  <= seeds_q[i-1];
      end
    end
  end

  // seeds, then one multiply per stage
  // d0 and the third address are kept apart, so that the prompt build has no flops for them
  seed_t [SeedsPerPass-1:0]                         seed_q;
  seed_t [SeedsPerPass-1:0]                         seed_prod_q;
  logic  [SeedsPerPass-1:0][NumProj-1:0][ProdW-1:0] rinv_prod_q;
  logic  [SeedsPerPass-1:0][NumProj-1:0][ProdW-1:0] tanl_prod_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[ReadLatency-1]) begin
      for (int k = 0; k < SeedsPerPass; k++) begin
        seed_q[k] <= seed_of(seed_i[k]);
      end
    end
    if (valid_q[ReadLatency]) begin
      seed_prod_q <= seed_q;
      for (int k = 0; k < SeedsPerPass; k++) begin
        for (int i = 0; i < NumProj; i++) begin
          rinv_prod_q[k][i] <= ProdW'(seed_q[k].par.rinv) * $signed({1'b0, radius_i[i]});
          tanl_prod_q[k][i] <= ProdW'(seed_q[k].par.tanl) * $signed({1'b0, radius_i[i]});
        end
      end
    end
  end

  // d0 term of the displaced build, in the stage of the other products
  logic [SeedsPerPass-1:0][NumProj-1:0][SumW-1:0] d0_term;

  if (Triplets) begin : g_d0
    logic signed [SeedsPerPass-1:0][D0W-1:0] d0_q;
    logic signed [SeedsPerPass-1:0][D0W-1:0] d0_prod_seed_q;
    logic [SeedsPerPass-1:0][AddrW-1:0] third_q;
    logic [SeedsPerPass-1:0][AddrW-1:0] third_prod_q;
    logic [SeedsPerPass-1:0][NumProj-1:0][D0ProdW-1:0] d0_prod_q;

    always_ff @(posedge clk_i) begin
      if (valid_q[ReadLatency-1]) begin
        for (int k = 0; k < SeedsPerPass; k++) begin
          d0_q[k]    <= seed_i[k].par.d0;
          third_q[k] <= seed_i[k].third_addr;
        end
      end
      if (valid_q[ReadLatency]) begin
        d0_prod_seed_q <= d0_q;
        third_prod_q   <= third_q;
        for (int k = 0; k < SeedsPerPass; k++) begin
          for (int i = 0; i < NumProj; i++) begin
            d0_prod_q[k][i] <= D0ProdW'($signed(d0_q[k])) * $signed({1'b0, d0_proj_i[i]});
          end
        end
      end
    end

    always_comb begin
      for (int k = 0; k < SeedsPerPass; k++) begin
        load_seed_o[k] = seed3_of(seed_prod_q[k]);
        load_seed_o[k].par.d0 = d0_prod_seed_q[k];
        load_seed_o[k].third_addr = third_prod_q[k];
      end
    end

    always_comb begin
      for (int k = 0; k < SeedsPerPass; k++) begin
        for (int i = 0; i < NumProj; i++) begin
          d0_term[k][i] = SumW'($signed(d0_prod_q[k][i]) >>> D0Shift);
        end
      end
    end
  end else begin : g_no_d0
    assign d0_term = '0;

    always_comb begin
      for (int k = 0; k < SeedsPerPass; k++) begin
        load_seed_o[k] = seed3_of(seed_prod_q[k]);
      end
    end
  end

  // projections
  always_comb begin
    for (int k = 0; k < SeedsPerPass; k++) begin
      for (int i = 0; i < NumProj; i++) begin
        // without triplet types the two-term sum is kept, which maps smaller than a zero term
        if (Triplets) begin
          load_phi_o[k][i] = sat_par(
              SumW'(seed_prod_q[k].par.phi0) - SumW'($signed(rinv_prod_q[k][i]) >>> PhiShift)
              - d0_term[k][i]);
        end else begin
          load_phi_o[k][i] = sat_par(
              SumW'(seed_prod_q[k].par.phi0) - SumW'($signed(rinv_prod_q[k][i]) >>> PhiShift));
        end
        load_z_o[k][i] =
            sat_par(SumW'(seed_prod_q[k].par.z0) + SumW'($signed(tanl_prod_q[k][i]) >>> ZShift));
      end
    end
  end

  localparam int unsigned Last = Stages - 1;

  assign load_o            = valid_q[Last];
  assign load_engine_o     = engine_q[Last];
  assign load_page_o       = page_q[Last];
  assign load_region_o     = region_q[Last];
  assign load_stype_o      = stype_q[Last];
  assign load_pass_o       = pass_q[Last];
  assign load_seeds_o      = seeds_q[Last];
  assign load_min_layers_o = min_layers_i;

  // windows of the loaded type, searched over the built types to keep the index in range
  always_comb begin
    load_win_phi_o = '0;
    load_win_z_o   = '0;
    for (int s = 0; s < NumTypes; s++) begin
      if (stype_q[Last] == TypeW'(s)) begin
        load_win_phi_o = win_phi_i[s];
        load_win_z_o   = win_z_i[s];
      end
    end
  end

  `GCT_ASSERT(grant_known_type, grant_i.valid |-> 32'(grant_i.tidx) < NumTypes)
  `GCT_ASSERT(load_known_type, load_o |-> 32'(stype_q[Last]) < NumTypes)
  `GCT_ASSERT(grant_has_seeds, grant_i.valid |-> grant_seeds_i != '0)

endmodule
