`include "gct_assert.svh"

module gct_kf_commit
  import gct_pkg::*;
  import gct_kf_pkg::*;
#(
    parameter int unsigned Entries = NumPar,
    parameter int unsigned Covs = NumCov,
    parameter int unsigned KW = GainW,
    parameter int unsigned KFrac = GainFrac,
    parameter type ctx_t = kf_ctx_t
) (
    input  logic                                clk_i,
    input  ctx_t                                ctx_i,
    input  logic        [  PassW-1:0]           pass_i,
    input  logic                                hit_i,
    input  logic                                det_ok_i,
    input  logic        [Entries-1:0][  KW-1:0] k1_i,
    input  logic        [Entries-1:0][  KW-1:0] k2_i,
    input  logic signed [  WvecW-1:0]           w1_i,
    input  logic signed [  WvecW-1:0]           w2_i,
    input  logic        [Entries-1:0][CovW-1:0] c1_i,
    input  logic        [Entries-1:0][CovW-1:0] c2_i,
    input  logic signed [   ResW-1:0]           e1_i,
    input  logic signed [   ResW-1:0]           e2_i,
    output ctx_t                                ctx_o,
    output logic        [Entries-1:0][ParW-1:0] x_pre_o,
    output logic        [  Chi2W-1:0]           chi2_o
);

  localparam int unsigned XProdW = KW + ResW;
  localparam int unsigned PProdW = CovW + KW;
  localparam int unsigned QProdW = ResW + WvecW;
  localparam int unsigned DxW = XProdW + 1 - KFrac;
  localparam int unsigned DpW = PProdW + 1 - KFrac;
  localparam int unsigned QW = QProdW + 1 - Chi2Shift;
  localparam logic signed [QW-1:0] QMax = QW'(Chi2LayerMax);
  localparam logic signed [XProdW:0] DxRound = (XProdW + 1)'(1) <<< (KFrac - 1);

  // every product is taken as two half products, and the halves are summed with the pair
  // in the next stage, so no stage holds a full multiply and a wide add
  localparam int unsigned ResLoW = ResW / 2;
  localparam int unsigned CovLoW = CovW / 2;
  localparam int unsigned WvecLoW = WvecW / 2;
  localparam int unsigned XHiW = KW + ResW - ResLoW;
  localparam int unsigned XLoW = KW + ResLoW + 1;
  localparam int unsigned PHiW = KW + CovW - CovLoW;
  localparam int unsigned PLoW = KW + CovLoW + 1;
  localparam int unsigned QHiW = ResW + WvecW - WvecLoW;
  localparam int unsigned QLoW = ResW + WvecLoW + 1;

  typedef struct packed {
    ctx_t             ctx;
    logic [PassW-1:0] pass;
    logic             hit;
    logic             det_ok;
  } carry_t;

  // half products of the gain with the residual, the columns and w
  logic signed [XHiW-1:0] px_hi_d[2][Entries], px_hi_q[2][Entries];
  logic signed [XLoW-1:0] px_lo_d[2][Entries], px_lo_q[2][Entries];
  logic signed [PHiW-1:0] pp_hi_d[2][Covs], pp_hi_q[2][Covs];
  logic signed [PLoW-1:0] pp_lo_d[2][Covs], pp_lo_q[2][Covs];
  logic signed [QHiW-1:0] pq_hi_d[2], pq_hi_q[2];
  logic signed [QLoW-1:0] pq_lo_d[2], pq_lo_q[2];
  carry_t carry21_q;

  logic signed [ResW-ResLoW-1:0] e_hi[2];
  logic signed [ResLoW:0] e_lo[2];
  logic signed [CovW-CovLoW-1:0] c_hi[2][Entries];
  logic signed [CovLoW:0] c_lo[2][Entries];
  logic signed [WvecW-WvecLoW-1:0] w_hi[2];
  logic signed [WvecLoW:0] w_lo[2];

  always_comb begin
    e_hi[0] = e1_i[ResW-1:ResLoW];
    e_lo[0] = {1'b0, e1_i[ResLoW-1:0]};
    e_hi[1] = e2_i[ResW-1:ResLoW];
    e_lo[1] = {1'b0, e2_i[ResLoW-1:0]};
    w_hi[0] = w1_i[WvecW-1:WvecLoW];
    w_lo[0] = {1'b0, w1_i[WvecLoW-1:0]};
    w_hi[1] = w2_i[WvecW-1:WvecLoW];
    w_lo[1] = {1'b0, w2_i[WvecLoW-1:0]};
    for (int unsigned i = 0; i < Entries; i++) begin
      c_hi[0][i] = c1_i[i][CovW-1:CovLoW];
      c_lo[0][i] = {1'b0, c1_i[i][CovLoW-1:0]};
      c_hi[1][i] = c2_i[i][CovW-1:CovLoW];
      c_lo[1][i] = {1'b0, c2_i[i][CovLoW-1:0]};
    end
    for (int unsigned j = 0; j < Entries; j++) begin
      px_hi_d[0][j] = XHiW'($signed(k1_i[j])) * XHiW'(e_hi[0]);
      px_lo_d[0][j] = XLoW'($signed(k1_i[j])) * XLoW'(e_lo[0]);
      px_hi_d[1][j] = XHiW'($signed(k2_i[j])) * XHiW'(e_hi[1]);
      px_lo_d[1][j] = XLoW'($signed(k2_i[j])) * XLoW'(e_lo[1]);
    end
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i; j < Entries; j++) begin
        pp_hi_d[0][cov_index_of(i, j, Entries)] = PHiW'(c_hi[0][i]) * PHiW'($signed(k1_i[j]));
        pp_lo_d[0][cov_index_of(i, j, Entries)] = PLoW'(c_lo[0][i]) * PLoW'($signed(k1_i[j]));
        pp_hi_d[1][cov_index_of(i, j, Entries)] = PHiW'(c_hi[1][i]) * PHiW'($signed(k2_i[j]));
        pp_lo_d[1][cov_index_of(i, j, Entries)] = PLoW'(c_lo[1][i]) * PLoW'($signed(k2_i[j]));
      end
    end
    pq_hi_d[0] = QHiW'(e1_i) * QHiW'(w_hi[0]);
    pq_lo_d[0] = QLoW'(e1_i) * QLoW'(w_lo[0]);
    pq_hi_d[1] = QHiW'(e2_i) * QHiW'(w_hi[1]);
    pq_lo_d[1] = QLoW'(e2_i) * QLoW'(w_lo[1]);
  end

  always_ff @(posedge clk_i) begin
    px_hi_q   <= px_hi_d;
    px_lo_q   <= px_lo_d;
    pp_hi_q   <= pp_hi_d;
    pp_lo_q   <= pp_lo_d;
    pq_hi_q   <= pq_hi_d;
    pq_lo_q   <= pq_lo_d;
    carry21_q <= '{ctx: ctx_i, pass: pass_i, hit: hit_i, det_ok: det_ok_i};
  end

  // corrections and the quadratic form, four terms per sum
  logic signed [DxW-1:0] dx_d[Entries], dx_q[Entries];
  logic signed [DpW-1:0] dp_d[Covs], dp_q[Covs];
  logic signed [QW-1:0] q_d, q_q;
  carry_t carry22_q;

  always_comb begin
    for (int unsigned j = 0; j < Entries; j++) begin
      dx_d[j] = DxW'(((XProdW + 1)'(px_hi_q[0][j]) <<< ResLoW) + (XProdW + 1)'(px_lo_q[0][j])
                     + ((XProdW + 1)'(px_hi_q[1][j]) <<< ResLoW) + (XProdW + 1)'(px_lo_q[1][j])
                     + DxRound >>> KFrac);
    end
    for (int unsigned m = 0; m < Covs; m++) begin
      dp_d[m] = DpW'(((PProdW + 1)'(pp_hi_q[0][m]) <<< CovLoW) + (PProdW + 1)'(pp_lo_q[0][m])
                     + ((PProdW + 1)'(pp_hi_q[1][m]) <<< CovLoW) + (PProdW + 1)'(pp_lo_q[1][m])
                     >>> KFrac);
    end
    q_d = QW'(((QProdW + 1)'(pq_hi_q[0]) <<< WvecLoW) + (QProdW + 1)'(pq_lo_q[0])
              + ((QProdW + 1)'(pq_hi_q[1]) <<< WvecLoW) + (QProdW + 1)'(pq_lo_q[1])
              >>> Chi2Shift);
  end

  always_ff @(posedge clk_i) begin
    dx_q <= dx_d;
    dp_q <= dp_d;
    q_q <= q_d;
    carry22_q <= carry21_q;
  end

  // new state, taken only for a hit with a usable determinant
  ctx_t ctx_d, ctx23_q, ctx24_q;
  logic [Chi2LayerW-1:0] chi2_new;
  logic update;

  always_comb begin
    ctx_d  = carry22_q.ctx;
    update = carry22_q.hit && carry22_q.det_ok;
    if (q_q < 0) begin
      chi2_new = '0;
    end else if (q_q > QMax) begin
      chi2_new = Chi2LayerW'(Chi2LayerMax);
    end else begin
      chi2_new = Chi2LayerW'(q_q);
    end
    if (!carry22_q.hit) begin
      chi2_new = '0;
    end else if (!carry22_q.det_ok) begin
      chi2_new = Chi2LayerW'(Chi2LayerMax);
    end
    if (update) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        ctx_d.x[j] = ParW'(sat_wide(wide_t'($signed(carry22_q.ctx.x[j])) + wide_t'(dx_q[j]), ParW));
      end
      for (int unsigned m = 0; m < Covs; m++) begin
        ctx_d.cov[m] =
            CovW'(sat_wide(wide_t'($signed(carry22_q.ctx.cov[m])) - wide_t'(dp_q[m]), CovW));
      end
    end
    ctx_d.chi2_layer[carry22_q.pass] = chi2_new;
  end

  always_ff @(posedge clk_i) begin
    ctx23_q <= ctx_d;
    ctx24_q <= ctx23_q;
  end

  // total chi-square, which cannot reach the top of its range
  logic [Chi2W-1:0] chi2_d, chi2_q;

  always_comb begin
    chi2_d = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      chi2_d = chi2_d + Chi2W'(ctx23_q.chi2_layer[l]);
    end
  end

  always_ff @(posedge clk_i) begin
    chi2_q <= chi2_d;
  end

  assign ctx_o   = ctx24_q;
  assign x_pre_o = ctx23_q.x;
  assign chi2_o  = chi2_q;

  `GCT_ASSERT_INIT(chi2_sum_fits, NumLayers * Chi2LayerMax <= Chi2Max)
  `GCT_ASSERT_INIT(commit_latency, CommitStages == 4)
  `GCT_ASSERT_INIT(covariance_entries, Covs == Entries * (Entries + 1) / 2)

endmodule
