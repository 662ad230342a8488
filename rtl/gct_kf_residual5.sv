`include "gct_assert.svh"

module gct_kf_residual5
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic                      clk_i,
    input  kf5_par_t                  x_i,
    input  logic        [RadiusW-1:0] r_i,
    input  logic        [ SlopeW-1:0] g_i,
    input  logic signed [   ResW-1:0] m1_i,
    input  logic signed [   ResW-1:0] m2_i,
    output logic signed [   ResW-1:0] e1_o,
    output logic signed [   ResW-1:0] e2_o
);

  localparam int unsigned AW = ParW;
  localparam int unsigned BW = ParW + RadiusW - ZShift;
  localparam int unsigned DlW = 24;
  localparam int unsigned CoefW = 16;
  localparam int unsigned TW = DlW + CoefW - 1;
  localparam int unsigned VW = 25;
  localparam int unsigned EpW = 24;
  localparam int unsigned Ep2W = 28;
  localparam int unsigned AfvW = 28;
  localparam int unsigned LamW = 24;
  localparam int unsigned BLW = 26;
  localparam int unsigned RiseW = 28;
  localparam int unsigned T1W = 27;
  localparam int unsigned T2W = 31;
  localparam int unsigned SumW = 32;
  localparam int unsigned RatioW = 20;
  localparam int unsigned TurnW = 21;
  localparam int unsigned RoundShift = 18;
  localparam int unsigned CurvShift = 37;
  localparam int unsigned MixShift = 36;
  localparam int unsigned ArgFrac = 4;
  localparam int unsigned TurnShift = RoundShift + ArgFrac;
  localparam int unsigned Stages = Residual5Stages;

  localparam wide_t Half18 = wide_t'(1) <<< (RoundShift - 1);
  localparam wide_t One18 = wide_t'(1) <<< RoundShift;

  logic signed [  RW-1:0] r_signed;
  logic signed [SlopeW:0] g_signed;

  assign r_signed = $signed({1'b0, r_i});
  assign g_signed = $signed({1'b0, g_i});

  // operands that wait for their stage
  logic signed [ParW-1:0] phi0_14, z0_8;
  logic signed [ResW-1:0] m1_15, m2_9;

  gct_kf_delay #(
      .Width(ParW),
      .Depth(Stages - 2)
  ) u_phi0_delay (
      .clk_i (clk_i),
      .data_i(x_i[ParPhi0]),
      .data_o(phi0_14)
  );

  gct_kf_delay #(
      .Width(ResW),
      .Depth(Stages - 1)
  ) u_m1_delay (
      .clk_i (clk_i),
      .data_i(m1_i),
      .data_o(m1_15)
  );

  gct_kf_delay #(
      .Width(ParW),
      .Depth(Stages - 8)
  ) u_z0_delay (
      .clk_i (clk_i),
      .data_i(x_i[ParZ0]),
      .data_o(z0_8)
  );

  gct_kf_delay #(
      .Width(ResW),
      .Depth(Stages - 7)
  ) u_m2_delay (
      .clk_i (clk_i),
      .data_i(m2_i),
      .data_o(m2_9)
  );

  // r C / 2, a, b and d0 / r
  logic signed [ArgW-1:0] af_0, af_1, af_2, af_3;
  logic signed [AW-1:0] a_0;
  logic signed [BW-1:0] b_0, b_1, b_2, b_3, b_4;
  logic signed [DlW-1:0] dl_0, dl_1, dl_2, dl_3;

  always_ff @(posedge clk_i) begin
    af_0 <= ArgW'(((wide_t'($signed(
        x_i[ParRinv]
    )) * wide_t'(r_signed)) + (wide_t'(1) <<< 7)) >>> 8);
    a_0 <= AW'(((wide_t'($signed(x_i[ParRinv])) * wide_t'(r_signed)) + (wide_t'(1) <<< 11)) >>> 12);
    b_0 <= BW'(((wide_t'($signed(x_i[ParTanl])) * wide_t'(r_signed)) + (wide_t'(1) <<< 8)) >>> 9);
    dl_0 <= DlW'(((wide_t'($signed(x_i[ParD0])) * wide_t'(g_signed)) + (wide_t'(1) <<< 11)) >>> 12);
    af_1 <= af_0;
    b_1 <= b_0;
    dl_1 <= dl_0;
    af_2 <= af_1;
    b_2 <= b_1;
    dl_2 <= dl_1;
    af_3 <= af_2;
    b_3 <= b_2;
    dl_3 <= dl_2;
    b_4 <= b_3;
  end

  // series of the prompt prediction, from a
  logic [RatioW-1:0] ratio_4, ratio_5, ratio_6;

  gct_kf_asin u_asin (
      .clk_i  (clk_i),
      .arg_i  (a_0),
      .ratio_o(ratio_4)
  );

  always_ff @(posedge clk_i) begin
    ratio_5 <= ratio_4;
    ratio_6 <= ratio_5;
  end

  // dl times the curvature constant, then with dl and af
  logic signed [TW-1:0] t_1;

  always_ff @(posedge clk_i) begin
    t_1 <= TW'(wide_t'(dl_0) * wide_t'(CurvD0Coef));
  end

  logic signed [TW+DlW/2-1:0] vh_2;
  logic signed [TW+DlW/2:0] vl_2;
  logic signed [TW+ArgW/2-1:0] eh_2;
  logic signed [TW+ArgW/2:0] el_2;

  always_ff @(posedge clk_i) begin
    vh_2 <= (TW + DlW / 2)'(wide_t'(t_1) * wide_t'($signed(dl_1[DlW-1:DlW/2])));
    vl_2 <= (TW + DlW / 2 + 1)'(wide_t'(t_1) * wide_t'($signed({1'b0, dl_1[DlW/2-1:0]})));
    eh_2 <= (TW + ArgW / 2)'(wide_t'(t_1) * wide_t'($signed(af_1[ArgW-1:ArgW/2])));
    el_2 <= (TW + ArgW / 2 + 1)'(wide_t'(t_1) * wide_t'($signed({1'b0, af_1[ArgW/2-1:0]})));
  end

  // v = (d0 / r)^2 and ep = C d0
  logic signed [ VW-1:0] v_3;
  logic signed [EpW-1:0] ep_3;

  always_ff @(posedge clk_i) begin
    v_3 <= VW'(((wide_t'(vh_2) <<< (DlW / 2)) + wide_t'(vl_2) + (wide_t'(1) <<< (CurvShift - 1)))
               >>> CurvShift);
    ep_3 <= EpW'(((wide_t'(eh_2) <<< (ArgW / 2)) + wide_t'(el_2) + (wide_t'(1) <<< (MixShift - 1)))
                 >>> MixShift);
  end

  // ep^2, af v and lambda
  logic signed [EpW+EpW/2-1:0] sh_4;
  logic signed [EpW+EpW/2:0] sl_4;
  logic signed [ArgW+VW/2:0] uh_4;
  logic signed [ArgW+VW/2:0] ul_4;
  logic signed [LamW-1:0] lam_4;
  logic signed [EpW-1:0] ep_4, ep_5, ep_6;
  logic signed [DlW:0] afdl_4, afdl_5;

  always_ff @(posedge clk_i) begin
    sh_4   <= (EpW + EpW / 2)'(wide_t'(ep_3) * wide_t'($signed(ep_3[EpW-1:EpW/2])));
    sl_4   <= (EpW + EpW / 2 + 1)'(wide_t'(ep_3) * wide_t'($signed({1'b0, ep_3[EpW/2-1:0]})));
    uh_4   <= (ArgW + VW / 2 + 1)'(wide_t'(af_3) * wide_t'($signed(v_3[VW-1:VW/2])));
    ul_4   <= (ArgW + VW / 2 + 1)'(wide_t'(af_3) * wide_t'($signed({1'b0, v_3[VW/2-1:0]})));
    lam_4  <= LamW'(One18 - ((wide_t'(v_3) + wide_t'(ep_3) + wide_t'(1)) >>> 1));
    ep_4   <= ep_3;
    afdl_4 <= (DlW + 1)'(wide_t'(af_3) + wide_t'(dl_3));
  end

  logic signed [Ep2W-1:0] ep2_5, ep2_6;
  logic signed [AfvW-1:0] afv_5;
  logic signed [BW+LamW/2-1:0] bh_5;
  logic signed [BW+LamW/2:0] bl_5;

  always_ff @(posedge clk_i) begin
    ep2_5  <= Ep2W'(((wide_t'(sh_4) <<< (EpW / 2)) + wide_t'(sl_4) + Half18) >>> RoundShift);
    afv_5  <= AfvW'(((wide_t'(uh_4) <<< (VW / 2)) + wide_t'(ul_4) + Half18) >>> RoundShift);
    bh_5   <= (BW + LamW / 2)'(wide_t'(b_4) * wide_t'($signed(lam_4[LamW-1:LamW/2])));
    bl_5   <= (BW + LamW / 2 + 1)'(wide_t'(b_4) * wide_t'($signed({1'b0, lam_4[LamW/2-1:0]})));
    ep_5   <= ep_4;
    afdl_5 <= afdl_4;
  end

  // A0 and bL
  logic signed [ArgW-1:0] a0_6, a0_7, a0_8;
  logic signed [BLW-1:0] bl_6;

  always_ff @(posedge clk_i) begin
    a0_6  <= ArgW'(sat_wide(wide_t'(afdl_5) + wide_t'(afv_5), ArgW));
    bl_6  <= BLW'(((wide_t'(bh_5) <<< (LamW / 2)) + wide_t'(bl_5) + Half18) >>> RoundShift);
    ep_6  <= ep_5;
    ep2_6 <= ep2_5;
  end

  // second-order terms in e, and bL with the series
  logic signed [ArgW+EpW/2-1:0] ph_7;
  logic signed [ArgW+EpW/2:0] pl_7;
  logic signed [ArgW+Ep2W/2-1:0] qh_7;
  logic signed [ArgW+Ep2W/2:0] ql_7;
  logic signed [BLW/2+RatioW:0] rh_7;
  logic signed [BLW/2+RatioW+1:0] rl_7;
  logic signed [RatioW:0] ratio_signed;

  assign ratio_signed = $signed({1'b0, ratio_6});

  always_ff @(posedge clk_i) begin
    ph_7 <= (ArgW + EpW / 2)'(wide_t'(a0_6) * wide_t'($signed(ep_6[EpW-1:EpW/2])));
    pl_7 <= (ArgW + EpW / 2 + 1)'(wide_t'(a0_6) * wide_t'($signed({1'b0, ep_6[EpW/2-1:0]})));
    qh_7 <= (ArgW + Ep2W / 2)'(wide_t'(a0_6) * wide_t'($signed(ep2_6[Ep2W-1:Ep2W/2])));
    ql_7 <= (ArgW + Ep2W / 2 + 1)'(wide_t'(a0_6) * wide_t'($signed({1'b0, ep2_6[Ep2W/2-1:0]})));
    rh_7 <= (BLW / 2 + RatioW + 1)'(wide_t'($signed(bl_6[BLW-1:BLW/2])) * wide_t'(ratio_signed));
    rl_7 <= (BLW / 2 + RatioW + 2)'(wide_t'($signed(
        {1'b0, bl_6[BLW/2-1:0]}
    )) * wide_t'(ratio_signed));
    a0_7 <= a0_6;
  end

  logic signed [  T1W-1:0] t1_8;
  logic signed [  T2W-1:0] t2_8;
  logic signed [RiseW-1:0] rise_8;

  always_ff @(posedge clk_i) begin
    t1_8   <= T1W'(((wide_t'(ph_7) <<< (EpW / 2)) + wide_t'(pl_7) + Half18) >>> RoundShift);
    t2_8   <= T2W'(((wide_t'(qh_7) <<< (Ep2W / 2)) + wide_t'(ql_7) + Half18) >>> RoundShift);
    rise_8 <= RiseW'(((wide_t'(rh_7) <<< (BLW / 2)) + wide_t'(rl_7) + Half18) >>> RoundShift);
    a0_8   <= a0_7;
  end

  // A1, its 18-bit form A, and the z prediction
  logic signed [SumW-1:0] sum_a1;
  logic signed [ArgW-1:0] a1_9;
  logic signed [  AW-1:0] arg_9;
  logic signed [ResW-1:0] p2_9;

  assign sum_a1 = SumW'(wide_t'(a0_8) - wide_t'(t1_8) + wide_t'(t2_8));

  always_ff @(posedge clk_i) begin
    a1_9  <= ArgW'(sat_wide(wide_t'(sum_a1), ArgW));
    arg_9 <= AW'(sat_wide((wide_t'(sum_a1) + (wide_t'(1) <<< (ArgFrac - 1))) >>> ArgFrac, AW));
    p2_9  <= ResW'(sat_wide(wide_t'(z0_8) + wide_t'(rise_8), ResW));
  end

  // series from A, while A1 and the z residual wait
  logic [RatioW-1:0] ratio_a_13;
  logic signed [ArgW-1:0] a1_13;
  logic signed [ResW-1:0] e2_10;

  gct_kf_asin u_asin_a (
      .clk_i  (clk_i),
      .arg_i  (arg_9),
      .ratio_o(ratio_a_13)
  );

  always_ff @(posedge clk_i) begin
    e2_10 <= ResW'(sat_wide(wide_t'(m2_9) - wide_t'(p2_9), ResW));
  end

  gct_kf_delay #(
      .Width(ArgW),
      .Depth(4)
  ) u_a1_delay (
      .clk_i (clk_i),
      .data_i(a1_9),
      .data_o(a1_13)
  );

  gct_kf_delay #(
      .Width(ResW),
      .Depth(Stages - 11)
  ) u_e2_delay (
      .clk_i (clk_i),
      .data_i(e2_10),
      .data_o(e2_o)
  );

  // phi prediction with a single rounding to quarter phi units
  logic signed [TurnW-1:0] turn_14;
  logic signed [ResW-1:0] p1_15, e1_16;

  always_ff @(posedge clk_i) begin
    turn_14 <= TurnW'((wide_t'(a1_13) * wide_t'($signed(
        {1'b0, ratio_a_13}
    )) + Half18 + (wide_t'(1) <<< (TurnShift - 1))) >>> TurnShift);
    p1_15 <= ResW'(sat_wide(wide_t'(phi0_14) - wide_t'(turn_14), ResW));
    e1_16 <= ResW'(sat_wide(wide_t'(m1_15) - wide_t'(p1_15), ResW));
  end

  assign e1_o = e1_16;

  `GCT_ASSERT_INIT(residual5_latency, Residual5Stages == 17)

endmodule
