`include "gct_assert.svh"

module gct_seed_calc
  import gct_pkg::*;
#(
    parameter int unsigned SeedType = 0
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     valid_i,
    input  logic signed [PhiStoredW-1:0]             inner_phi_i,
    input  logic signed [        ZW-1:0]             inner_z_i,
    input  logic        [   RadiusW-1:0]             inner_r_i,
    input  logic        [     AddrW-1:0]             inner_addr_i,
    input  logic signed [PhiStoredW-1:0]             outer_phi_i,
    input  logic signed [        ZW-1:0]             outer_z_i,
    input  logic        [   RadiusW-1:0]             outer_r_i,
    input  logic        [     AddrW-1:0]             outer_addr_i,
    input  logic        [  GapBaseW-1:0]             gap_base_i,
    input  const_wr_t                                const_wr_i,
    input  logic                                     bank_i,
    input  logic        [      CutW-1:0]             rinv_max_i,
    input  logic        [      CutW-1:0]             z0_max_i,
    output logic                                     valid_o,
    output logic                                     pass_o,
    output seed_t                                    seed_o
);

  localparam int unsigned Stages = 8;
  localparam int unsigned GapIndexW = $clog2(GapEntries);
  localparam int unsigned DrW = RadiusW + 1;
  localparam int unsigned DphiW = PhiStoredW + 1;
  localparam int unsigned DzW = ZW + 1;
  localparam int unsigned OffsetW = GapBaseW + 2;
  localparam int unsigned InvW = RecipW + 1;
  localparam int unsigned ProdPhiW = DphiW + InvW;
  localparam int unsigned ProdZW = DzW + InvW;
  localparam int unsigned ProdRW = ParW + RadiusW + 1;
  localparam int unsigned SumW = ParW + 6;
  localparam int unsigned WideW = 40;
  localparam int unsigned CutCmpW = ParW + 1;

  localparam int unsigned RinvShift = 10;
  localparam int unsigned TanlShift = 12;
  localparam int unsigned Phi0Shift = 12;
  localparam int unsigned Z0Shift = 9;
  localparam int unsigned PhiScale = 2;
  localparam int unsigned ZScale = 3;

  localparam logic signed [OffsetW-1:0] LastGap = OffsetW'(GapEntries - 1);

  // one return at the end, because Verilator 5.052 loses the coverage count of an if arm
  // that ends in a return
  function automatic logic signed [ParW-1:0] sat_par(input logic signed [WideW-1:0] value);
    logic signed [WideW-1:0] upper;
    logic signed [ ParW-1:0] result;
    upper = value >>> (ParW - 1);
    if (upper == '0 || upper == '1) begin
      result = value[ParW-1:0];
    end else begin
      result = value[WideW-1] ? {1'b1, {(ParW - 1) {1'b0}}} : {1'b0, {(ParW - 1) {1'b1}}};
    end
    return result;
  endfunction

  function automatic logic within_cut(input logic signed [ParW-1:0] value,
                                      input logic [CutW-1:0] limit);
    logic signed [CutCmpW-1:0] wide;
    logic signed [CutCmpW-1:0] bound;
    wide  = CutCmpW'(value);
    bound = $signed(CutCmpW'(limit));
    return (wide <= bound) && (wide >= -bound);
  endfunction

  // carried along the pipe
  localparam int unsigned InnerDepth = 6;
  localparam int unsigned AddrDepth = Stages - 1;

  logic        [    Stages-1:0] valid_q;
  logic signed [PhiStoredW-1:0] inner_phi_q [InnerDepth];
  logic signed [        ZW-1:0] inner_z_q   [InnerDepth];
  logic        [   RadiusW-1:0] inner_r_q   [InnerDepth];
  logic        [     AddrW-1:0] inner_addr_q[ AddrDepth];
  logic        [     AddrW-1:0] outer_addr_q[ AddrDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    inner_phi_q[0]  <= inner_phi_i;
    inner_z_q[0]    <= inner_z_i;
    inner_r_q[0]    <= inner_r_i;
    inner_addr_q[0] <= inner_addr_i;
    outer_addr_q[0] <= outer_addr_i;
    for (int k = 1; k < InnerDepth; k++) begin
      inner_phi_q[k] <= inner_phi_q[k-1];
      inner_z_q[k]   <= inner_z_q[k-1];
      inner_r_q[k]   <= inner_r_q[k-1];
    end
    for (int k = 1; k < AddrDepth; k++) begin
      inner_addr_q[k] <= inner_addr_q[k-1];
      outer_addr_q[k] <= outer_addr_q[k-1];
    end
  end

  // differences
  logic signed [  DrW-1:0] dr_q;
  logic signed [DphiW-1:0] dphi_q[3];
  logic signed [  DzW-1:0] dz_q  [3];

  always_ff @(posedge clk_i) begin
    dr_q      <= $signed({1'b0, outer_r_i}) - $signed({1'b0, inner_r_i});
    dphi_q[0] <= DphiW'(outer_phi_i) - DphiW'(inner_phi_i);
    dz_q[0]   <= DzW'(outer_z_i) - DzW'(inner_z_i);
    for (int k = 1; k < 3; k++) begin
      dphi_q[k] <= dphi_q[k-1];
      dz_q[k]   <= dz_q[k-1];
    end
  end

  // gap index
  logic signed [  OffsetW-1:0] gap_offset;
  logic        [GapIndexW-1:0] gap_index_d;
  logic        [GapIndexW-1:0] gap_index_q;

  always_comb begin
    gap_offset = OffsetW'(dr_q) - $signed(OffsetW'(gap_base_i));
    if (gap_offset < 0) begin
      gap_index_d = '0;
    end else if (gap_offset > LastGap) begin
      gap_index_d = '1;
    end else begin
      gap_index_d = gap_offset[GapIndexW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    gap_index_q <= gap_index_d;
  end

  // gap reciprocal
  logic [RecipW-1:0] inv_q;

  gct_recip_table #(
      .Table  (TBL_GAP_RECIP),
      .Entries(GapEntries),
      .Row    (SeedType),
      .Default(gct_const_pkg::DefaultConsts.gap_recip[SeedType])
  ) u_gap_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .re_i      (1'b1),
      .bank_i    (bank_i),
      .index_i   (gap_index_q),
      .rdata_o   (inv_q)
  );

  // first products
  logic signed [    InvW-1:0] inv_signed;
  logic signed [ProdPhiW-1:0] prod_phi_q;
  logic signed [  ProdZW-1:0] prod_z_q;

  assign inv_signed = $signed({1'b0, inv_q});

  always_ff @(posedge clk_i) begin
    prod_phi_q <= ProdPhiW'(dphi_q[2]) * ProdPhiW'(inv_signed);
    prod_z_q   <= ProdZW'(dz_q[2]) * ProdZW'(inv_signed);
  end

  // curvature and slope
  logic signed [ProdPhiW-1:0] neg_prod_phi;
  logic signed [    ParW-1:0] rinv_q       [3];
  logic signed [    ParW-1:0] tanl_q       [3];

  assign neg_prod_phi = -prod_phi_q;

  always_ff @(posedge clk_i) begin
    rinv_q[0] <= sat_par(WideW'(neg_prod_phi >>> RinvShift));
    tanl_q[0] <= sat_par(WideW'(prod_z_q >>> TanlShift));
    for (int k = 1; k < 3; k++) begin
      rinv_q[k] <= rinv_q[k-1];
      tanl_q[k] <= tanl_q[k-1];
    end
  end

  // second products
  logic signed [ RadiusW:0] radius_signed;
  logic signed [ProdRW-1:0] phi_term_q;
  logic signed [ProdRW-1:0] z_term_q;

  assign radius_signed = $signed({1'b0, inner_r_q[4]});

  always_ff @(posedge clk_i) begin
    phi_term_q <= ProdRW'(rinv_q[0]) * ProdRW'(radius_signed);
    z_term_q   <= ProdRW'(tanl_q[0]) * ProdRW'(radius_signed);
  end

  // intercepts
  logic signed [SumW-1:0] phi0_sum;
  logic signed [SumW-1:0] z0_sum;
  logic signed [ParW-1:0] phi0_q;
  logic signed [ParW-1:0] z0_q;

  assign phi0_sum = (SumW'(inner_phi_q[5]) <<< PhiScale) + SumW'(phi_term_q >>> Phi0Shift);
  assign z0_sum   = (SumW'(inner_z_q[5]) <<< ZScale) - SumW'(z_term_q >>> Z0Shift);

  always_ff @(posedge clk_i) begin
    phi0_q <= sat_par(WideW'(phi0_sum));
    z0_q   <= sat_par(WideW'(z0_sum));
  end

  // cuts
  always_ff @(posedge clk_i) begin
    pass_o            <= within_cut(rinv_q[2], rinv_max_i) && within_cut(z0_q, z0_max_i);
    seed_o.par.rinv   <= rinv_q[2];
    seed_o.par.phi0   <= phi0_q;
    seed_o.par.tanl   <= tanl_q[2];
    seed_o.par.z0     <= z0_q;
    seed_o.inner_addr <= inner_addr_q[AddrDepth-1];
    seed_o.outer_addr <= outer_addr_q[AddrDepth-1];
  end

  assign valid_o = valid_q[Stages-1];

  `GCT_ASSERT(seed_known, valid_o |-> !$isunknown({pass_o, seed_o}))

endmodule
