`include "gct_assert.svh"

module gct_kf_commit
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic                                clk_i,
    input  kf_ctx_t                             ctx_i,
    input  logic        [ PassW-1:0]            pass_i,
    input  logic                                hit_i,
    input  logic                                det_ok_i,
    input  logic        [NumPar-1:0][GainW-1:0] k1_i,
    input  logic        [NumPar-1:0][GainW-1:0] k2_i,
    input  logic signed [ WvecW-1:0]            w1_i,
    input  logic signed [ WvecW-1:0]            w2_i,
    input  kf_col_t                             c1_i,
    input  kf_col_t                             c2_i,
    input  logic signed [  ResW-1:0]            e1_i,
    input  logic signed [  ResW-1:0]            e2_i,
    output kf_ctx_t                             ctx_o,
    output logic        [ Chi2W-1:0]            chi2_o
);

  localparam int unsigned XProdW = GainW + ResW;
  localparam int unsigned PProdW = CovW + GainW;
  localparam int unsigned QProdW = ResW + WvecW;
  localparam int unsigned DxW = XProdW + 1 - GainFrac;
  localparam int unsigned DpW = PProdW + 1 - GainFrac;
  localparam int unsigned QW = QProdW + 1 - Chi2Shift;
  localparam logic signed [QW-1:0] QMax = QW'(Chi2LayerMax);

  typedef struct packed {
    kf_ctx_t          ctx;
    logic [PassW-1:0] pass;
    logic             hit;
    logic             det_ok;
  } carry_t;

  // products of the gain with the residual, the columns and w
  logic signed [XProdW-1:0] px_d[2][NumPar], px_q[2][NumPar];
  logic signed [PProdW-1:0] pp_d[2][NumCov], pp_q[2][NumCov];
  logic signed [QProdW-1:0] pq_d[2], pq_q[2];
  carry_t carry21_q;

  always_comb begin
    for (int unsigned j = 0; j < NumPar; j++) begin
      px_d[0][j] = XProdW'($signed(k1_i[j])) * XProdW'(e1_i);
      px_d[1][j] = XProdW'($signed(k2_i[j])) * XProdW'(e2_i);
    end
    for (int unsigned i = 0; i < NumPar; i++) begin
      for (int unsigned j = i; j < NumPar; j++) begin
        pp_d[0][cov_index(i, j)] = PProdW'($signed(c1_i[i])) * PProdW'($signed(k1_i[j]));
        pp_d[1][cov_index(i, j)] = PProdW'($signed(c2_i[i])) * PProdW'($signed(k2_i[j]));
      end
    end
    pq_d[0] = QProdW'(e1_i) * QProdW'(w1_i);
    pq_d[1] = QProdW'(e2_i) * QProdW'(w2_i);
  end

  always_ff @(posedge clk_i) begin
    px_q <= px_d;
    pp_q <= pp_d;
    pq_q <= pq_d;
    carry21_q <= '{ctx: ctx_i, pass: pass_i, hit: hit_i, det_ok: det_ok_i};
  end

  // corrections and the quadratic form
  logic signed [DxW-1:0] dx_d[NumPar], dx_q[NumPar];
  logic signed [DpW-1:0] dp_d[NumCov], dp_q[NumCov];
  logic signed [QW-1:0] q_d, q_q;
  carry_t carry22_q;

  always_comb begin
    for (int unsigned j = 0; j < NumPar; j++) begin
      dx_d[j] = DxW'(((XProdW + 1)'(px_q[0][j]) + (XProdW + 1)'(px_q[1][j])) >>> GainFrac);
    end
    for (int unsigned m = 0; m < NumCov; m++) begin
      dp_d[m] = DpW'(((PProdW + 1)'(pp_q[0][m]) + (PProdW + 1)'(pp_q[1][m])) >>> GainFrac);
    end
    q_d = QW'(((QProdW + 1)'(pq_q[0]) + (QProdW + 1)'(pq_q[1])) >>> Chi2Shift);
  end

  always_ff @(posedge clk_i) begin
    dx_q <= dx_d;
    dp_q <= dp_d;
    q_q <= q_d;
    carry22_q <= carry21_q;
  end

  // new state, taken only for a hit with a usable determinant
  kf_ctx_t ctx_d, ctx23_q, ctx24_q;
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
      for (int unsigned j = 0; j < NumPar; j++) begin
        ctx_d.x[j] = ParW'(sat_wide(wide_t'($signed(carry22_q.ctx.x[j])) + wide_t'(dx_q[j]), ParW));
      end
      for (int unsigned m = 0; m < NumCov; m++) begin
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

  assign ctx_o  = ctx24_q;
  assign chi2_o = chi2_q;

  `GCT_ASSERT_INIT(chi2_sum_fits, NumLayers * Chi2LayerMax <= Chi2Max)
  `GCT_ASSERT_INIT(commit_latency, CommitStages == 4)

endmodule
