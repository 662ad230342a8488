`include "gct_assert.svh"

module gct_kf_predict
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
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
  localparam logic signed [ParProdW-1:0] TurnArgRound = ParProdW'(1) <<< (PhiShift - 1);
  localparam logic signed [ParProdW-1:0] RiseArgRound = ParProdW'(1) <<< (ZShift - 1);

  logic signed [RW-1:0] r_signed;
  assign r_signed = $signed({1'b0, r_i});

  // helix and covariance times r
  logic signed [ParProdW-1:0] rinv_r_d, rinv_r_q;
  logic signed [ParProdW-1:0] tanl_r_d, tanl_r_q;
  logic signed [CovProdW-1:0] col0_r_d[NumPar], col0_r_q[NumPar];
  logic signed [CovProdW-1:0] col2_r_d[NumPar], col2_r_q[NumPar];
  logic signed [CovW-1:0] col1_q[NumPar];
  logic signed [CovW-1:0] col3_q[NumPar];
  logic [RadiusW-1:0] r2_q;
  logic [CovW-1:0] var_phi2_q, var_z2_q;

  always_comb begin
    rinv_r_d = ParProdW'($signed(x_i[ParRinv])) * ParProdW'(r_signed) + TurnArgRound;
    tanl_r_d = ParProdW'($signed(x_i[ParTanl])) * ParProdW'(r_signed) + RiseArgRound;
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
    r2_q <= r_i;
    var_phi2_q <= var_phi_i;
    var_z2_q <= var_z_i;
  end

  // columns of P H^T
  logic signed [CovW-1:0] c1_d[NumPar], c1_q[NumPar];
  logic signed [CovW-1:0] c2_d[NumPar], c2_q[NumPar];
  logic [RadiusW-1:0] r3_q;
  logic [CovW-1:0] var_phi3_q, var_z3_q;

  always_comb begin
    for (int unsigned i = 0; i < NumPar; i++) begin
      c1_d[i] = CovW'(sat_wide(wide_t'(col1_q[i]) - (wide_t'(col0_r_q[i]) >>> PhiShift), CovW));
      c2_d[i] = CovW'(sat_wide(wide_t'(col3_q[i]) + (wide_t'(col2_r_q[i]) >>> ZShift), CovW));
    end
  end

  always_ff @(posedge clk_i) begin
    c1_q <= c1_d;
    c2_q <= c2_d;
    r3_q <= r2_q;
    var_phi3_q <= var_phi2_q;
    var_z3_q <= var_z2_q;
  end

  // products for H P H^T
  logic signed [CovProdW-1:0] c10_r_d, c10_r_q, c20_r_d, c20_r_q, c22_r_d, c22_r_q;
  logic signed [CovW-1:0] c1_4_q[NumPar], c2_4_q[NumPar];
  logic [CovW-1:0] var_phi4_q, var_z4_q;
  logic signed [RW-1:0] r3_signed;

  always_comb begin
    r3_signed = $signed({1'b0, r3_q});
    c10_r_d   = CovProdW'(c1_q[ParRinv]) * CovProdW'(r3_signed);
    c20_r_d   = CovProdW'(c2_q[ParRinv]) * CovProdW'(r3_signed);
    c22_r_d   = CovProdW'(c2_q[ParTanl]) * CovProdW'(r3_signed);
  end

  always_ff @(posedge clk_i) begin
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
    c1_5_q <= c1_4_q;
    c2_5_q <= c2_4_q;
  end

  assign s11_o = s11_q;
  assign s12_o = s12_q;
  assign s22_o = s22_q;

  always_comb begin
    for (int unsigned i = 0; i < NumPar; i++) begin
      c1_o[i] = c1_5_q[i];
      c2_o[i] = c2_5_q[i];
    end
  end

  // residual on the circle, beside the covariance
  localparam int unsigned AW = ParW + RadiusW - PhiShift;
  localparam int unsigned BW = ParW + RadiusW - ZShift;
  localparam int unsigned SqProdW = 2 * AW;
  localparam int unsigned SqW = 2 * (AW - 1) - SqShift;
  localparam int unsigned SeriesW = 19;
  localparam int unsigned RatioW = SeriesW + 1;
  localparam int unsigned SeriesSumW = RatioW + SeriesShift;
  localparam int unsigned TurnProdW = AW + RatioW + 1;
  localparam int unsigned TurnW = AW + RatioW - RatioShift;
  localparam int unsigned RiseProdW = BW + RatioW + 1;
  localparam int unsigned RiseW = BW + RatioW - RatioShift;
  localparam int unsigned RatioStages = ResidualStages - 3;

  localparam logic signed [SqProdW-1:0] SqRound = SqProdW'(1) <<< (SqShift - 1);
  localparam logic [SeriesSumW-1:0] SeriesRound = SeriesSumW'(1) << (SeriesShift - 1);
  localparam logic [SeriesSumW-1:0] RatioOne = SeriesSumW'(1) << RatioShift;
  localparam logic signed [TurnProdW-1:0] TurnRound = TurnProdW'(1) <<< (RatioShift - 1);
  localparam logic signed [RiseProdW-1:0] RiseRound = RiseProdW'(1) <<< (RatioShift - 1);

  // The next coefficient and the leading one of the ratio are added before the shift. This is
  // exact because both are multiples of 2^16, and it leaves one carry chain per stage.
  localparam logic [SeriesSumW-1:0] Horner2Bias =
      (SeriesSumW'(AsinCoef4) << SeriesShift) + SeriesRound;
  localparam logic [SeriesSumW-1:0] Horner1Bias =
      (SeriesSumW'(AsinCoef2) << SeriesShift) + SeriesRound;
  localparam logic [SeriesSumW-1:0] RatioBias = (RatioOne << SeriesShift) + SeriesRound;

  // largest values of the series, reached at the largest q
  localparam longint unsigned SqMax = (longint'(1) << SqW) - 1;
  localparam longint unsigned SeriesHalf = longint'(SeriesRound);
  localparam longint unsigned Horner2Max =
      longint'(AsinCoef4) + ((longint'(AsinCoef6) * SqMax + SeriesHalf) >> SeriesShift);
  localparam longint unsigned Horner1Max =
      longint'(AsinCoef2) + ((Horner2Max * SqMax + SeriesHalf) >> SeriesShift);
  localparam longint unsigned RatioMax =
      longint'(RatioOne) + ((Horner1Max * SqMax + SeriesHalf) >> SeriesShift);

  // thread valid beside the series
  logic [RatioStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RatioStages-2:0], valid_i};
    end
  end

  // operands wait for their stage
  logic signed [AW-1:0] a_2, a_6;
  logic signed [BW-1:0] b_2, b_6;
  logic signed [ParW-1:0] phi0_7, z0_7;
  logic signed [ResW-1:0] m1_8, m2_8;

  assign a_2 = AW'(rinv_r_q >>> PhiShift);
  assign b_2 = BW'(tanl_r_q >>> ZShift);

  gct_kf_delay #(
      .Width(AW + BW),
      .Depth(RatioStages - 1)
  ) u_arg_delay (
      .clk_i (clk_i),
      .data_i({a_2, b_2}),
      .data_o({a_6, b_6})
  );

  gct_kf_delay #(
      .Width(2 * ParW),
      .Depth(ResidualStages - 2)
  ) u_offset_delay (
      .clk_i (clk_i),
      .data_i({x_i[ParPhi0], x_i[ParZ0]}),
      .data_o({phi0_7, z0_7})
  );

  gct_kf_delay #(
      .Width(2 * ResW),
      .Depth(ResidualStages - 1)
  ) u_meas_delay (
      .clk_i (clk_i),
      .data_i({m1_i, m2_i}),
      .data_o({m1_8, m2_8})
  );

  // q
  logic signed [SqProdW-1:0] sq_sum;
  logic [SqW-1:0] sq_d, sq_q;

  always_comb begin
    sq_sum = SqProdW'(a_2) * SqProdW'(a_2) + SqRound;
    sq_d   = SqW'(sq_sum >>> SqShift);
  end

  always_ff @(posedge clk_i) begin
    sq_q <= sq_d;
  end

  // h2 plus the coefficient of a^4
  logic [SeriesSumW-1:0] horner2_sum;
  logic [SeriesW-1:0] horner2_d, horner2_q;
  logic [SqW-1:0] sq_4_q;

  always_comb begin
    horner2_sum = SeriesSumW'(AsinCoef6) * SeriesSumW'(sq_q) + Horner2Bias;
    horner2_d   = SeriesW'(horner2_sum >> SeriesShift);
  end

  always_ff @(posedge clk_i) begin
    horner2_q <= horner2_d;
    sq_4_q <= sq_q;
  end

  // h1 plus the coefficient of a^2
  logic [SeriesSumW-1:0] horner1_sum;
  logic [SeriesW-1:0] horner1_d, horner1_q;
  logic [SqW-1:0] sq_5_q;

  always_comb begin
    horner1_sum = SeriesSumW'(horner2_q) * SeriesSumW'(sq_4_q) + Horner1Bias;
    horner1_d   = SeriesW'(horner1_sum >> SeriesShift);
  end

  always_ff @(posedge clk_i) begin
    horner1_q <= horner1_d;
    sq_5_q <= sq_4_q;
  end

  // w, held as the ratio 2^18 + w
  logic [SeriesSumW-1:0] ratio_sum;
  logic [RatioW-1:0] ratio_d, ratio_q;

  always_comb begin
    ratio_sum = SeriesSumW'(horner1_q) * SeriesSumW'(sq_5_q) + RatioBias;
    ratio_d   = RatioW'(ratio_sum >> SeriesShift);
  end

  always_ff @(posedge clk_i) begin
    ratio_q <= ratio_d;
  end

  // a and b times the ratio
  logic signed [RatioW:0] ratio_signed;
  logic signed [TurnProdW-1:0] turn_sum;
  logic signed [RiseProdW-1:0] rise_sum;
  logic signed [TurnW-1:0] turn_d, turn_q;
  logic signed [RiseW-1:0] rise_d, rise_q;

  always_comb begin
    ratio_signed = $signed({1'b0, ratio_q});
    turn_sum = TurnProdW'(a_6) * TurnProdW'(ratio_signed) + TurnRound;
    rise_sum = RiseProdW'(b_6) * RiseProdW'(ratio_signed) + RiseRound;
    turn_d = TurnW'(turn_sum >>> RatioShift);
    rise_d = RiseW'(rise_sum >>> RatioShift);
  end

  always_ff @(posedge clk_i) begin
    turn_q <= turn_d;
    rise_q <= rise_d;
  end

  // prediction
  logic signed [ResW-1:0] p1_d, p1_q, p2_d, p2_q;

  always_comb begin
    p1_d = ResW'(sat_wide(wide_t'(phi0_7) - wide_t'(turn_q), ResW));
    p2_d = ResW'(sat_wide(wide_t'(z0_7) + wide_t'(rise_q), ResW));
  end

  always_ff @(posedge clk_i) begin
    p1_q <= p1_d;
    p2_q <= p2_d;
  end

  // residuals
  logic signed [ResW-1:0] e1_d, e1_q, e2_d, e2_q;

  always_comb begin
    e1_d = ResW'(sat_wide(wide_t'(m1_8) - wide_t'(p1_q), ResW));
    e2_d = ResW'(sat_wide(wide_t'(m2_8) - wide_t'(p2_q), ResW));
  end

  always_ff @(posedge clk_i) begin
    e1_q <= e1_d;
    e2_q <= e2_d;
  end

  assign e1_o = e1_q;
  assign e2_o = e2_q;

  `GCT_ASSERT_INIT(
      series_fits,
      Horner2Max < (1 << SeriesW) && Horner1Max < (1 << SeriesW) && RatioMax < (1 << RatioW))
  `GCT_ASSERT(horner2_in_range, valid_q[RatioStages-3] |-> 64'(horner2_q) <= Horner2Max)
  `GCT_ASSERT(horner1_in_range, valid_q[RatioStages-2] |-> 64'(horner1_q) <= Horner1Max)
  `GCT_ASSERT(ratio_in_range,
              valid_q[RatioStages-1] |-> 64'(ratio_q) >= 64'(RatioOne) && 64'(ratio_q) <= RatioMax)
  `GCT_ASSERT_INIT(residual_latency, ResidualStages == 8)
  `GCT_ASSERT_INIT(predict_latency, PredictStages == 4)

endmodule
