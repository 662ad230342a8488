`include "gct_assert.svh"

module gct_kf_recip
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  const_wr_t                           const_wr_i,
    input  logic                                valid_i,
    input  logic                                bank_i,
    input  logic signed [  CovW-1:0]            s11_i,
    input  logic signed [  CovW-1:0]            s12_i,
    input  logic signed [  CovW-1:0]            s22_i,
    output logic                                det_ok_o,
    output logic        [  LenW-1:0]            n_o,
    output logic        [ MantW-1:0]            y1_o,
    output logic        [NumAdj-1:0][MantW-1:0] am_o,
    output logic        [NumAdj-1:0][ ExpW-1:0] f_o
);

  localparam int unsigned HiProdW = CovW + HalfW;
  localparam int unsigned LoProdW = CovW + HalfW + 1;
  localparam int unsigned AdjW = CovW + 1;
  localparam int unsigned MagW = CovW;
  localparam int unsigned ProdW = 2 * MantW;
  localparam int unsigned TW = MantW + 1;
  localparam int unsigned TableDepth = RecipStages - 5;
  localparam logic [TW-1:0] UOne = TW'(1) << MantW;
  localparam logic [MantW-1:0] MantMax = '1;
  localparam logic signed [ExpW-1:0] MantFracExp = ExpW'(MantFrac);
  localparam logic signed [ExpW-1:0] MantExp = ExpW'(MantW);

  // bank and valid follow the thread up to the table stage
  logic [TableDepth-1:0] valid_q;
  logic [TableDepth-1:0] bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TableDepth-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    bank_q <= {bank_q[TableDepth-2:0], bank_i};
  end

  // partial products of the determinant, exponents of adj(S)
  logic signed [HiProdW-1:0] a_hi_d, a_hi_q, b_hi_d, b_hi_q;
  logic signed [LoProdW-1:0] a_lo_d, a_lo_q, b_lo_d, b_lo_q;
  logic signed [AdjW-1:0] adj_d[NumAdj], adj_q[NumAdj];
  logic signed [ExpW-1:0] f_d[NumAdj], f6_q[NumAdj];
  logic [MagW-1:0] mag[NumAdj];

  always_comb begin
    a_hi_d = HiProdW'(s11_i) * HiProdW'($signed(s22_i[CovW-1:HalfW]));
    a_lo_d = LoProdW'(s11_i) * LoProdW'($signed({1'b0, s22_i[HalfW-1:0]}));
    b_hi_d = HiProdW'(s12_i) * HiProdW'($signed(s12_i[CovW-1:HalfW]));
    b_lo_d = LoProdW'(s12_i) * LoProdW'($signed({1'b0, s12_i[HalfW-1:0]}));
    adj_d[Adj11] = AdjW'(s22_i);
    adj_d[Adj12] = -AdjW'(s12_i);
    adj_d[Adj22] = AdjW'(s11_i);
    for (int unsigned a = 0; a < NumAdj; a++) begin
      mag[a] = MagW'(adj_d[a][AdjW-1] ? -adj_d[a] : adj_d[a]);
      if (mag[a] == '0) begin
        f_d[a] = '0;
      end else begin
        f_d[a] = ExpW'($signed({1'b0, bit_length(DetW'(mag[a]))})) - MantFracExp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    a_hi_q <= a_hi_d;
    a_lo_q <= a_lo_d;
    b_hi_q <= b_hi_d;
    b_lo_q <= b_lo_d;
    adj_q  <= adj_d;
    f6_q   <= f_d;
  end

  // full products, mantissas of adj(S)
  logic signed [DetW-1:0] prod_a_d, prod_a_q, prod_b_d, prod_b_q;
  logic [NumAdj-1:0][MantW-1:0] am_d, am7_q;
  logic [NumAdj-1:0][ExpW-1:0] f7_q;

  always_comb begin
    prod_a_d = (DetW'(a_hi_q) <<< HalfW) + DetW'(a_lo_q);
    prod_b_d = (DetW'(b_hi_q) <<< HalfW) + DetW'(b_lo_q);
    for (int unsigned a = 0; a < NumAdj; a++) begin
      am_d[a] = MantW'(shift_wide(wide_t'(adj_q[a]), -f6_q[a]));
    end
  end

  always_ff @(posedge clk_i) begin
    prod_a_q <= prod_a_d;
    prod_b_q <= prod_b_d;
    am7_q <= am_d;
    for (int unsigned a = 0; a < NumAdj; a++) begin
      f7_q[a] <= f6_q[a];
    end
  end

  // mantissas and exponents wait for the reciprocal
  gct_kf_delay #(
      .Width(NumAdj * (MantW + ExpW)),
      .Depth(RecipStages - 2)
  ) u_adj_delay (
      .clk_i (clk_i),
      .data_i({am7_q, f7_q}),
      .data_o({am_o, f_o})
  );

  // determinant
  logic signed [DetW-1:0] det_d, det8_q;

  assign det_d = prod_a_q - prod_b_q;

  always_ff @(posedge clk_i) begin
    det8_q <= det_d;
  end

  // leading one and normalized mantissa
  logic det_ok_d, det_ok9_q;
  logic [LenW-1:0] n_d, n9_q;
  logic [MantW-1:0] d_d, d9_q, d10_q;
  logic signed [ExpW-1:0] norm_shift;

  always_comb begin
    det_ok_d = !det8_q[DetW-1] && (det8_q != '0);
    n_d = bit_length(det8_q);
    norm_shift = MantExp - ExpW'($signed({1'b0, n_d}));
    d_d = MantW'(shift_wide(wide_t'(det8_q), norm_shift));
  end

  always_ff @(posedge clk_i) begin
    det_ok9_q <= det_ok_d;
    n9_q <= n_d;
    d9_q <= d_d;
  end

  gct_kf_delay #(
      .Width(LenW + 1),
      .Depth(RecipStages - 4)
  ) u_det_delay (
      .clk_i (clk_i),
      .data_i({n9_q, det_ok9_q}),
      .data_o({n_o, det_ok_o})
  );

  // table seed
  logic [RecipW-1:0] y0_10_q, y0_11_q, y0_12_q;

  gct_recip_table #(
      .Table  (TBL_FIT_RECIP),
      .Entries   (FitRecipEntries),
      .Default   (gct_const_pkg::DefaultConsts.fit_recip),
      .MacroDepth(128),
      .MacroWidth(64)
  ) u_fit_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .re_i      (1'b1),
      .bank_i    (bank_q[TableDepth-1]),
      .index_i   (d9_q[MantFrac-1:IdxLsb]),
      .rdata_o   (y0_10_q)
  );

  always_ff @(posedge clk_i) begin
    d10_q <= d9_q;
  end

  // newton step
  logic [ProdW-1:0] t_prod_d, t_prod_q;
  logic [TW-1:0] t;
  logic [MantW-1:0] u_d, u_q;
  logic [ProdW-1:0] yu_d, yu_q;
  logic [ProdW:0] y1_round;
  logic [MantW-1:0] y1_d, y1_q;

  always_comb begin
    t_prod_d = ProdW'(d10_q) * ProdW'(y0_10_q);
    t = TW'(t_prod_q >> MantFrac);
    if (t == '0) begin
      u_d = MantMax;
    end else if (t >= UOne) begin
      u_d = '0;
    end else begin
      u_d = MantW'(UOne - t);
    end
    yu_d = ProdW'(y0_12_q) * ProdW'(u_q);
    y1_round = (ProdW + 1)'(yu_q) + ((ProdW + 1)'(1) << (MantFrac - 1));
    if ((y1_round >> MantFrac) > (ProdW + 1)'(MantMax)) begin
      y1_d = MantMax;
    end else begin
      y1_d = MantW'(y1_round >> MantFrac);
    end
  end

  always_ff @(posedge clk_i) begin
    t_prod_q <= t_prod_d;
    y0_11_q <= y0_10_q;
    u_q <= u_d;
    y0_12_q <= y0_11_q;
    yu_q <= yu_d;
    y1_q <= y1_d;
  end

  assign y1_o = y1_q;

  `GCT_ASSERT(mantissa_normalized, valid_q[TableDepth-1] && det_ok9_q |-> d9_q[MantW-1])
  `GCT_ASSERT_INIT(recip_table_width, RecipW == MantW)

endmodule
