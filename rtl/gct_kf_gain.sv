`include "gct_assert.svh"

module gct_kf_gain
  import gct_pkg::*;
  import gct_kf_pkg::*;
#(
    parameter int unsigned Entries = NumPar,
    parameter int unsigned KW = GainW,
    parameter int unsigned KTermW = GainTermW,
    parameter int unsigned KOffset = GainOffset,
    // cycles between the gain inputs and a residual that is ready with them
    parameter int unsigned ResidualWait = 2
) (
    input  logic                                 clk_i,
    input  logic        [   LenW-1:0]            n_i,
    input  logic        [  MantW-1:0]            y1_i,
    input  logic        [ NumAdj-1:0][MantW-1:0] am_i,
    input  logic        [ NumAdj-1:0][ ExpW-1:0] f_i,
    input  logic        [Entries-1:0][ CovW-1:0] c1_i,
    input  logic        [Entries-1:0][ CovW-1:0] c2_i,
    input  logic signed [   ResW-1:0]            e1_i,
    input  logic signed [   ResW-1:0]            e2_i,
    output logic        [Entries-1:0][   KW-1:0] k1_o,
    output logic        [Entries-1:0][   KW-1:0] k2_o,
    output logic signed [  WvecW-1:0]            w1_o,
    output logic signed [  WvecW-1:0]            w2_o,
    output logic        [Entries-1:0][ CovW-1:0] c1_o,
    output logic        [Entries-1:0][ CovW-1:0] c2_o,
    output logic signed [   ResW-1:0]            e1_o,
    output logic signed [   ResW-1:0]            e2_o
);

  localparam int unsigned GProdW = 2 * MantW + 1;
  localparam int unsigned KProdW = CovW + MantW;
  localparam int unsigned WProdW = ResW + MantW;
  localparam logic signed [ExpW-1:0] GainOffsetExp = ExpW'(KOffset);
  localparam logic signed [ExpW-1:0] WvecOffsetExp = ExpW'(WvecOffset);

  // the four products of one gain row: c1*g11, c2*g12, c1*g12, c2*g22
  localparam int unsigned NumTerms = 4;

  // every product is taken as two half products and summed in the stage after
  localparam int unsigned CovLoW = CovW / 2;
  localparam int unsigned ResLoW = ResW / 2;
  localparam int unsigned KHiW = CovW - CovLoW + MantW;
  localparam int unsigned KLoW = CovLoW + 1 + MantW;
  localparam int unsigned WHiW = ResW - ResLoW + MantW;
  localparam int unsigned WLoW = ResLoW + 1 + MantW;

  // c and e ride along to the products
  logic [Entries-1:0][CovW-1:0] c1_15_q, c1_16_q, c2_15_q, c2_16_q;
  logic signed [ResW-1:0] e1_15_q, e1_16_q, e2_15_q, e2_16_q;
  logic signed [ResW-1:0] e1_sel, e2_sel;

  always_ff @(posedge clk_i) begin
    c1_15_q <= c1_i;
    c2_15_q <= c2_i;
    e1_15_q <= e1_i;
    e2_15_q <= e2_i;
    c1_16_q <= c1_15_q;
    c2_16_q <= c2_15_q;
    e1_16_q <= e1_15_q;
    e2_16_q <= e2_15_q;
  end

  assign e1_sel = (ResidualWait == 0) ? e1_i : e1_16_q;
  assign e2_sel = (ResidualWait == 0) ? e2_i : e2_16_q;

  gct_kf_delay #(
      .Width(2 * Entries * CovW + 2 * ResW),
      .Depth(GainStages - 2)
  ) u_pass (
      .clk_i (clk_i),
      .data_i({c1_16_q, c2_16_q, e1_sel, e2_sel}),
      .data_o({c1_o, c2_o, e1_o, e2_o})
  );

  // entries of S^-1 and their shifts
  logic signed [GProdW-1:0] gp_d[NumAdj], gp_q[NumAdj];
  logic signed [ExpW-1:0] shift_k_d[NumAdj], shift_k15_q[NumAdj], shift_k16_q[NumAdj];
  logic signed [ExpW-1:0] shift_w_d[NumAdj], shift_w15_q[NumAdj], shift_w16_q[NumAdj];
  logic signed [ExpW-1:0] n_signed;

  always_comb begin
    n_signed = ExpW'($signed({1'b0, n_i}));
    for (int unsigned a = 0; a < NumAdj; a++) begin
      gp_d[a] = GProdW'($signed(am_i[a])) * GProdW'($signed({1'b0, y1_i}));
      shift_k_d[a] = $signed(f_i[a]) - n_signed + GainOffsetExp;
      shift_w_d[a] = $signed(f_i[a]) - n_signed + WvecOffsetExp;
    end
  end

  always_ff @(posedge clk_i) begin
    gp_q <= gp_d;
    shift_k15_q <= shift_k_d;
    shift_w15_q <= shift_w_d;
  end

  logic signed [MantW-1:0] g_d[NumAdj], g_q[NumAdj];

  always_comb begin
    for (int unsigned a = 0; a < NumAdj; a++) begin
      g_d[a] = MantW'(sat_wide((wide_t'(gp_q[a]) >>> MantFrac), MantW));
    end
  end

  always_ff @(posedge clk_i) begin
    g_q <= g_d;
    shift_k16_q <= shift_k15_q;
    shift_w16_q <= shift_w15_q;
  end

  // half products with the columns and the residual
  logic signed [CovW-CovLoW-1:0] c_hi[2][Entries];
  logic signed [CovLoW:0] c_lo[2][Entries];
  logic signed [ResW-ResLoW-1:0] e_hi[2];
  logic signed [ResLoW:0] e_lo[2];
  logic signed [KHiW-1:0] pk_hi_d[NumTerms][Entries], pk_hi_q[NumTerms][Entries];
  logic signed [KLoW-1:0] pk_lo_d[NumTerms][Entries], pk_lo_q[NumTerms][Entries];
  logic signed [WHiW-1:0] pw_hi_d[NumTerms], pw_hi_q[NumTerms];
  logic signed [WLoW-1:0] pw_lo_d[NumTerms], pw_lo_q[NumTerms];
  logic signed [ExpW-1:0] shift_k17_q[NumAdj], shift_w17_q[NumAdj];

  always_comb begin
    for (int unsigned j = 0; j < Entries; j++) begin
      c_hi[0][j] = c1_16_q[j][CovW-1:CovLoW];
      c_lo[0][j] = {1'b0, c1_16_q[j][CovLoW-1:0]};
      c_hi[1][j] = c2_16_q[j][CovW-1:CovLoW];
      c_lo[1][j] = {1'b0, c2_16_q[j][CovLoW-1:0]};
    end
    e_hi[0] = e1_sel[ResW-1:ResLoW];
    e_lo[0] = {1'b0, e1_sel[ResLoW-1:0]};
    e_hi[1] = e2_sel[ResW-1:ResLoW];
    e_lo[1] = {1'b0, e2_sel[ResLoW-1:0]};
    for (int unsigned j = 0; j < Entries; j++) begin
      pk_hi_d[0][j] = KHiW'(c_hi[0][j]) * KHiW'(g_q[Adj11]);
      pk_lo_d[0][j] = KLoW'(c_lo[0][j]) * KLoW'(g_q[Adj11]);
      pk_hi_d[1][j] = KHiW'(c_hi[1][j]) * KHiW'(g_q[Adj12]);
      pk_lo_d[1][j] = KLoW'(c_lo[1][j]) * KLoW'(g_q[Adj12]);
      pk_hi_d[2][j] = KHiW'(c_hi[0][j]) * KHiW'(g_q[Adj12]);
      pk_lo_d[2][j] = KLoW'(c_lo[0][j]) * KLoW'(g_q[Adj12]);
      pk_hi_d[3][j] = KHiW'(c_hi[1][j]) * KHiW'(g_q[Adj22]);
      pk_lo_d[3][j] = KLoW'(c_lo[1][j]) * KLoW'(g_q[Adj22]);
    end
    pw_hi_d[0] = WHiW'(e_hi[0]) * WHiW'(g_q[Adj11]);
    pw_lo_d[0] = WLoW'(e_lo[0]) * WLoW'(g_q[Adj11]);
    pw_hi_d[1] = WHiW'(e_hi[1]) * WHiW'(g_q[Adj12]);
    pw_lo_d[1] = WLoW'(e_lo[1]) * WLoW'(g_q[Adj12]);
    pw_hi_d[2] = WHiW'(e_hi[0]) * WHiW'(g_q[Adj12]);
    pw_lo_d[2] = WLoW'(e_lo[0]) * WLoW'(g_q[Adj12]);
    pw_hi_d[3] = WHiW'(e_hi[1]) * WHiW'(g_q[Adj22]);
    pw_lo_d[3] = WLoW'(e_lo[1]) * WLoW'(g_q[Adj22]);
  end

  always_ff @(posedge clk_i) begin
    pk_hi_q <= pk_hi_d;
    pk_lo_q <= pk_lo_d;
    pw_hi_q <= pw_hi_d;
    pw_lo_q <= pw_lo_d;
    shift_k17_q <= shift_k16_q;
    shift_w17_q <= shift_w16_q;
  end

  // full products
  logic signed [KProdW-1:0] pk_d[NumTerms][Entries], pk_q[NumTerms][Entries];
  logic signed [WProdW-1:0] pw_d[NumTerms], pw_q[NumTerms];
  logic signed [ExpW-1:0] shift_k18_q[NumAdj], shift_w18_q[NumAdj];

  always_comb begin
    for (int unsigned m = 0; m < NumTerms; m++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        pk_d[m][j] = (KProdW'(pk_hi_q[m][j]) <<< CovLoW) + KProdW'(pk_lo_q[m][j]);
      end
      pw_d[m] = (WProdW'(pw_hi_q[m]) <<< ResLoW) + WProdW'(pw_lo_q[m]);
    end
  end

  always_ff @(posedge clk_i) begin
    pk_q <= pk_d;
    pw_q <= pw_d;
    shift_k18_q <= shift_k17_q;
    shift_w18_q <= shift_w17_q;
  end

  // scale every term to its fixed point
  localparam int unsigned TermAdj[NumTerms] = '{Adj11, Adj12, Adj12, Adj22};

  logic signed [KTermW-1:0] tk_d[NumTerms][Entries], tk_q[NumTerms][Entries];
  logic signed [WvecTermW-1:0] tw_d[NumTerms], tw_q[NumTerms];

  always_comb begin
    for (int unsigned m = 0; m < NumTerms; m++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        tk_d[m][j] =
            KTermW'(sat_wide(shift_wide(wide_t'(pk_q[m][j]), shift_k18_q[TermAdj[m]]), KTermW));
      end
      tw_d[m] =
          WvecTermW'(sat_wide(shift_wide(wide_t'(pw_q[m]), shift_w18_q[TermAdj[m]]), WvecTermW));
    end
  end

  always_ff @(posedge clk_i) begin
    tk_q <= tk_d;
    tw_q <= tw_d;
  end

  // gain rows and w
  logic [Entries-1:0][KW-1:0] k1_d, k1_q, k2_d, k2_q;
  logic signed [WvecW-1:0] w1_d, w1_q, w2_d, w2_q;

  always_comb begin
    for (int unsigned j = 0; j < Entries; j++) begin
      k1_d[j] = KW'(sat_wide(wide_t'(tk_q[0][j]) + wide_t'(tk_q[1][j]), KW));
      k2_d[j] = KW'(sat_wide(wide_t'(tk_q[2][j]) + wide_t'(tk_q[3][j]), KW));
    end
    w1_d = WvecW'(sat_wide(wide_t'(tw_q[0]) + wide_t'(tw_q[1]), WvecW));
    w2_d = WvecW'(sat_wide(wide_t'(tw_q[2]) + wide_t'(tw_q[3]), WvecW));
  end

  always_ff @(posedge clk_i) begin
    k1_q <= k1_d;
    k2_q <= k2_d;
    w1_q <= w1_d;
    w2_q <= w2_d;
  end

  assign k1_o = k1_q;
  assign k2_o = k2_q;
  assign w1_o = w1_q;
  assign w2_o = w2_q;

  `GCT_ASSERT_INIT(gain_latency, GainStages == 6)
  `GCT_ASSERT_INIT(residual_wait_supported, ResidualWait == 0 || ResidualWait == 2)

endmodule
