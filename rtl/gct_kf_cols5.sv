`include "gct_assert.svh"

module gct_kf_cols5
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic                      clk_i,
    input  kf5_cov_t                  cov_i,
    input  logic        [RadiusW-1:0] r_i,
    input  logic        [ SlopeW-1:0] g_i,
    input  logic        [   CovW-1:0] var_phi_i,
    input  logic        [   CovW-1:0] var_z_i,
    output kf5_col_t                  c1_o,
    output kf5_col_t                  c2_o,
    output logic signed [   CovW-1:0] s11_o,
    output logic signed [   CovW-1:0] s12_o,
    output logic signed [   CovW-1:0] s22_o
);

  localparam int unsigned CovProdW = CovW + RW;
  localparam int unsigned SlopeProdW = CovW + SlopeW + 1;

  logic signed [  RW-1:0] r_signed;
  logic signed [SlopeW:0] g_signed;

  assign r_signed = $signed({1'b0, r_i});
  assign g_signed = $signed({1'b0, g_i});

  function automatic logic signed [CovW-1:0] entry(input kf5_cov_t cov, input int unsigned i,
                                                   input int unsigned j);
    return $signed(cov[cov_index_of(i, j, NumPar5)]);
  endfunction

  // covariance times r and g
  logic signed [CovProdW-1:0] col0_r_q[NumPar5], col2_r_q[NumPar5];
  logic signed [SlopeProdW-1:0] col4_g_q[NumPar5];
  logic signed [CovW-1:0] col1_q[NumPar5], col3_q[NumPar5];
  logic [RadiusW-1:0] r2_q, r3_q;
  logic [SlopeW-1:0] g2_q, g3_q;
  logic [CovW-1:0] var_phi2_q, var_z2_q, var_phi3_q, var_z3_q, var_phi4_q, var_z4_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumPar5; i++) begin
      col0_r_q[i] <= CovProdW'(entry(cov_i, i, 0)) * CovProdW'(r_signed);
      col2_r_q[i] <= CovProdW'(entry(cov_i, i, 2)) * CovProdW'(r_signed);
      col4_g_q[i] <= SlopeProdW'(entry(cov_i, i, 4)) * SlopeProdW'(g_signed);
      col1_q[i]   <= entry(cov_i, i, 1);
      col3_q[i]   <= entry(cov_i, i, 3);
    end
    r2_q <= r_i;
    g2_q <= g_i;
    var_phi2_q <= var_phi_i;
    var_z2_q <= var_z_i;
  end

  // columns of P H^T, with the slope -g / 2^16 of phi in d0
  logic signed [CovW-1:0] c1_q[NumPar5], c2_q[NumPar5];

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumPar5; i++) begin
      c1_q[i] <= CovW'(sat_wide(
          wide_t'(col1_q[i]) - (wide_t'(col0_r_q[i]) >>> PhiShift)
                                - (wide_t'(col4_g_q[i]) >>> SlopeShift),
          CovW
      ));
      c2_q[i] <= CovW'(sat_wide(wide_t'(col3_q[i]) + (wide_t'(col2_r_q[i]) >>> ZShift), CovW));
    end
    r3_q <= r2_q;
    g3_q <= g2_q;
    var_phi3_q <= var_phi2_q;
    var_z3_q <= var_z2_q;
  end

  // products for H P H^T
  logic signed [  RW-1:0] r3_signed;
  logic signed [SlopeW:0] g3_signed;
  logic signed [CovProdW-1:0] c10_r_q, c20_r_q, c22_r_q;
  logic signed [SlopeProdW-1:0] c14_g_q, c24_g_q;
  logic signed [CovW-1:0] c1_4_q[NumPar5], c2_4_q[NumPar5];

  assign r3_signed = $signed({1'b0, r3_q});
  assign g3_signed = $signed({1'b0, g3_q});

  always_ff @(posedge clk_i) begin
    c10_r_q <= CovProdW'(c1_q[ParRinv]) * CovProdW'(r3_signed);
    c20_r_q <= CovProdW'(c2_q[ParRinv]) * CovProdW'(r3_signed);
    c22_r_q <= CovProdW'(c2_q[ParTanl]) * CovProdW'(r3_signed);
    c14_g_q <= SlopeProdW'(c1_q[ParD0]) * SlopeProdW'(g3_signed);
    c24_g_q <= SlopeProdW'(c2_q[ParD0]) * SlopeProdW'(g3_signed);
    c1_4_q <= c1_q;
    c2_4_q <= c2_q;
    var_phi4_q <= var_phi3_q;
    var_z4_q <= var_z3_q;
  end

  // innovation covariance S
  logic signed [CovW-1:0] s11_q, s12_q, s22_q;
  logic signed [CovW-1:0] c1_5_q[NumPar5], c2_5_q[NumPar5];

  always_ff @(posedge clk_i) begin
    s11_q <= CovW'(sat_wide(
        wide_t'(c1_4_q[ParPhi0]) - (wide_t'(c10_r_q) >>> PhiShift)
                            - (wide_t'(c14_g_q) >>> SlopeShift) + wide_t'({1'b0, var_phi4_q}),
        CovW
    ));
    s12_q <= CovW'(sat_wide(
        wide_t'(c2_4_q[ParPhi0]) - (wide_t'(c20_r_q) >>> PhiShift)
                            - (wide_t'(c24_g_q) >>> SlopeShift),
        CovW
    ));
    s22_q <= CovW'(sat_wide(
        wide_t'(c2_4_q[ParZ0]) + (wide_t'(c22_r_q) >>> ZShift) + wide_t'({1'b0, var_z4_q}), CovW
    ));
    c1_5_q <= c1_4_q;
    c2_5_q <= c2_4_q;
  end

  assign s11_o = s11_q;
  assign s12_o = s12_q;
  assign s22_o = s22_q;

  always_comb begin
    for (int unsigned i = 0; i < NumPar5; i++) begin
      c1_o[i] = c1_5_q[i];
      c2_o[i] = c2_5_q[i];
    end
  end

  `GCT_ASSERT_INIT(cols5_latency, PredictStages == 4)

endmodule
