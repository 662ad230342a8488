`include "gct_assert.svh"

module gct_kf_predict
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic                      clk_i,
    input  kf_par_t                   x_i,
    input  kf_cov_t                   cov_i,
    input  logic        [RadiusW-1:0] r_i,
    input  logic signed [   ResW-1:0] m1_i,
    input  logic signed [   ResW-1:0] m2_i,
    input  logic        [   CovW-1:0] var_phi_i,
    input  logic        [   CovW-1:0] var_z_i,
    output logic signed [   ResW-1:0] e1_o,
    output logic signed [   ResW-1:0] e2_o,
    output kf_col_t                   c1_o,
    output kf_col_t                   c2_o,
    output logic signed [   CovW-1:0] s11_o,
    output logic signed [   CovW-1:0] s12_o,
    output logic signed [   CovW-1:0] s22_o
);

  localparam int unsigned ParProdW = ParW + RW;
  localparam int unsigned CovProdW = CovW + RW;

  logic signed [RW-1:0] r_signed;
  assign r_signed = $signed({1'b0, r_i});

  // helix and covariance times r
  logic signed [ParProdW-1:0] rinv_r_d, rinv_r_q;
  logic signed [ParProdW-1:0] tanl_r_d, tanl_r_q;
  logic signed [CovProdW-1:0] col0_r_d[NumPar], col0_r_q[NumPar];
  logic signed [CovProdW-1:0] col2_r_d[NumPar], col2_r_q[NumPar];
  logic signed [CovW-1:0] col1_q[NumPar];
  logic signed [CovW-1:0] col3_q[NumPar];
  logic signed [ParW-1:0] phi0_q, z0_q;
  logic [RadiusW-1:0] r2_q;
  logic signed [ResW-1:0] m1_2_q, m2_2_q;
  logic [CovW-1:0] var_phi2_q, var_z2_q;

  always_comb begin
    rinv_r_d = ParProdW'($signed(x_i[ParRinv])) * ParProdW'(r_signed);
    tanl_r_d = ParProdW'($signed(x_i[ParTanl])) * ParProdW'(r_signed);
    for (int unsigned i = 0; i < NumPar; i++) begin
      col0_r_d[i] = CovProdW'($signed(cov_i[cov_index(i, 0)])) * CovProdW'(r_signed);
      col2_r_d[i] = CovProdW'($signed(cov_i[cov_index(i, 2)])) * CovProdW'(r_signed);
    end
  end

  always_ff @(posedge clk_i) begin
    rinv_r_q <= rinv_r_d;
    tanl_r_q <= tanl_r_d;
    col0_r_q <= col0_r_d;
    col2_r_q <= col2_r_d;
    for (int unsigned i = 0; i < NumPar; i++) begin
      col1_q[i] <= $signed(cov_i[cov_index(i, 1)]);
      col3_q[i] <= $signed(cov_i[cov_index(i, 3)]);
    end
    phi0_q <= $signed(x_i[ParPhi0]);
    z0_q <= $signed(x_i[ParZ0]);
    r2_q <= r_i;
    m1_2_q <= m1_i;
    m2_2_q <= m2_i;
    var_phi2_q <= var_phi_i;
    var_z2_q <= var_z_i;
  end

  // prediction and the columns of P H^T
  logic signed [ResW-1:0] p1_d, p1_q, p2_d, p2_q;
  logic signed [CovW-1:0] c1_d[NumPar], c1_q[NumPar];
  logic signed [CovW-1:0] c2_d[NumPar], c2_q[NumPar];
  logic [RadiusW-1:0] r3_q;
  logic signed [ResW-1:0] m1_3_q, m2_3_q;
  logic [CovW-1:0] var_phi3_q, var_z3_q;

  always_comb begin
    p1_d = ResW'(sat_wide(wide_t'(phi0_q) - (wide_t'(rinv_r_q) >>> PhiShift), ResW));
    p2_d = ResW'(sat_wide(wide_t'(z0_q) + (wide_t'(tanl_r_q) >>> ZShift), ResW));
    for (int unsigned i = 0; i < NumPar; i++) begin
      c1_d[i] = CovW'(sat_wide(wide_t'(col1_q[i]) - (wide_t'(col0_r_q[i]) >>> PhiShift), CovW));
      c2_d[i] = CovW'(sat_wide(wide_t'(col3_q[i]) + (wide_t'(col2_r_q[i]) >>> ZShift), CovW));
    end
  end

  always_ff @(posedge clk_i) begin
    p1_q <= p1_d;
    p2_q <= p2_d;
    c1_q <= c1_d;
    c2_q <= c2_d;
    r3_q <= r2_q;
    m1_3_q <= m1_2_q;
    m2_3_q <= m2_2_q;
    var_phi3_q <= var_phi2_q;
    var_z3_q <= var_z2_q;
  end

  // residuals and the products for H P H^T
  logic signed [ResW-1:0] e1_d, e1_q, e2_d, e2_q;
  logic signed [CovProdW-1:0] c10_r_d, c10_r_q, c20_r_d, c20_r_q, c22_r_d, c22_r_q;
  logic signed [CovW-1:0] c1_4_q[NumPar], c2_4_q[NumPar];
  logic [CovW-1:0] var_phi4_q, var_z4_q;
  logic signed [RW-1:0] r3_signed;

  always_comb begin
    r3_signed = $signed({1'b0, r3_q});
    e1_d = ResW'(sat_wide(wide_t'(m1_3_q) - wide_t'(p1_q), ResW));
    e2_d = ResW'(sat_wide(wide_t'(m2_3_q) - wide_t'(p2_q), ResW));
    c10_r_d = CovProdW'(c1_q[ParRinv]) * CovProdW'(r3_signed);
    c20_r_d = CovProdW'(c2_q[ParRinv]) * CovProdW'(r3_signed);
    c22_r_d = CovProdW'(c2_q[ParTanl]) * CovProdW'(r3_signed);
  end

  always_ff @(posedge clk_i) begin
    e1_q <= e1_d;
    e2_q <= e2_d;
    c10_r_q <= c10_r_d;
    c20_r_q <= c20_r_d;
    c22_r_q <= c22_r_d;
    c1_4_q <= c1_q;
    c2_4_q <= c2_q;
    var_phi4_q <= var_phi3_q;
    var_z4_q <= var_z3_q;
  end

  // innovation covariance S
  logic signed [CovW-1:0] s11_d, s11_q, s12_d, s12_q, s22_d, s22_q;
  logic signed [ResW-1:0] e1_5_q, e2_5_q;
  logic signed [CovW-1:0] c1_5_q[NumPar], c2_5_q[NumPar];

  always_comb begin
    s11_d = CovW'(sat_wide(wide_t'(c1_4_q[ParPhi0]) - (wide_t'(c10_r_q) >>> PhiShift) +
                           wide_t'({1'b0, var_phi4_q}), CovW));
    s12_d = CovW'(sat_wide(wide_t'(c2_4_q[ParPhi0]) - (wide_t'(c20_r_q) >>> PhiShift), CovW));
    s22_d = CovW'(sat_wide(wide_t'(c2_4_q[ParZ0]) + (wide_t'(c22_r_q) >>> ZShift) +
                           wide_t'({1'b0, var_z4_q}), CovW));
  end

  always_ff @(posedge clk_i) begin
    s11_q  <= s11_d;
    s12_q  <= s12_d;
    s22_q  <= s22_d;
    e1_5_q <= e1_q;
    e2_5_q <= e2_q;
    c1_5_q <= c1_4_q;
    c2_5_q <= c2_4_q;
  end

  assign e1_o  = e1_5_q;
  assign e2_o  = e2_5_q;
  assign s11_o = s11_q;
  assign s12_o = s12_q;
  assign s22_o = s22_q;

  always_comb begin
    for (int unsigned i = 0; i < NumPar; i++) begin
      c1_o[i] = c1_5_q[i];
      c2_o[i] = c2_5_q[i];
    end
  end

  `GCT_ASSERT_INIT(predict_latency, PredictStages == 4)

endmodule
