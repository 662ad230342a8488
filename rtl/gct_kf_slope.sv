`include "gct_assert.svh"

module gct_kf_slope
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  const_wr_t               const_wr_i,
    input  logic                    valid_i,
    input  logic                    bank_i,
    input  logic      [RadiusW-1:0] r_i,
    output logic      [ SlopeW-1:0] g_o
);

  localparam int unsigned RLenW = $clog2(RadiusW + 1);
  localparam int unsigned ProdW = 2 * MantW;
  localparam int unsigned TW = MantW + 1;
  localparam int unsigned CoefW = $clog2(D0SlopeCoef + 1);
  localparam int unsigned GProdW = MantW + CoefW;
  localparam int unsigned RoundStages = SlopeStages - 1;
  localparam logic [TW-1:0] UOne = TW'(1) << MantW;
  localparam logic [MantW-1:0] MantMax = '1;
  localparam logic [SlopeW-1:0] SlopeMax = '1;
  localparam int unsigned ShiftW = RLenW + 1;
  localparam logic [ShiftW-1:0] RoundBase = ShiftW'(5);

  // leading one of r, which is below 2^12
  logic [RLenW-1:0] nr_d;
  logic [MantW-1:0] dr_d, dr1_q, dr2_q;
  logic [RoundStages-1:0][RLenW-1:0] nr_q;
  logic [RoundStages-1:0] zero_q;
  logic valid1_q;
  logic bank1_q;

  always_comb begin
    nr_d = '0;
    for (int unsigned i = 0; i < RadiusW; i++) begin
      if (r_i[i]) nr_d = RLenW'(i + 1);
    end
    dr_d = MantW'({r_i, {(MantW - RadiusW) {1'b0}}} << (RLenW'(RadiusW) - nr_d));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    dr1_q <= dr_d;
    bank1_q <= bank_i;
    nr_q <= {nr_q[RoundStages-2:0], nr_d};
    zero_q <= {zero_q[RoundStages-2:0], r_i == '0};
  end

  // table seed, read with the bank of the thread
  logic [RecipW-1:0] y0_2_q, y0_3_q, y0_4_q;

  gct_recip_table #(
      .Table     (TBL_FIT_RECIP),
      .Entries   (FitRecipEntries),
      .Default   (gct_const_pkg::DefaultConsts.fit_recip),
      .MacroDepth(128),
      .MacroWidth(64)
  ) u_fit_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .re_i      (1'b1),
      .bank_i    (bank1_q),
      .index_i   (dr1_q[MantFrac-1:IdxLsb]),
      .rdata_o   (y0_2_q)
  );

  always_ff @(posedge clk_i) begin
    dr2_q <= dr1_q;
  end

  // newton step, as for the determinant
  logic [ProdW-1:0] t_prod_d, t_prod_q;
  logic [TW-1:0] t;
  logic [MantW-1:0] u_d, u_q;
  logic [ProdW-1:0] yu_d, yu_q;
  logic [ProdW:0] y1_round;
  logic [MantW-1:0] y1_d, y1_q;

  always_comb begin
    t_prod_d = ProdW'(dr2_q) * ProdW'(y0_2_q);
    t = TW'(t_prod_q >> MantFrac);
    if (t == '0) begin
      u_d = MantMax;
    end else if (t >= UOne) begin
      u_d = '0;
    end else begin
      u_d = MantW'(UOne - t);
    end
    yu_d = ProdW'(y0_4_q) * ProdW'(u_q);
    y1_round = (ProdW + 1)'(yu_q) + ((ProdW + 1)'(1) << (MantFrac - 1));
    if ((y1_round >> MantFrac) > (ProdW + 1)'(MantMax)) begin
      y1_d = MantMax;
    end else begin
      y1_d = MantW'(y1_round >> MantFrac);
    end
  end

  always_ff @(posedge clk_i) begin
    t_prod_q <= t_prod_d;
    y0_3_q <= y0_2_q;
    u_q <= u_d;
    y0_4_q <= y0_3_q;
    yu_q <= yu_d;
    y1_q <= y1_d;
  end

  // slope, rounded at the bit given by the length of r
  logic [GProdW-1:0] gp_d, gp_q;
  logic [GProdW-1:0] g_half;
  logic [GProdW-1:0] g_round;
  logic [SlopeW-1:0] g_d, g_q;

  always_comb begin
    gp_d = GProdW'(y1_q) * GProdW'(D0SlopeCoef);
    g_half = gp_q >> (ShiftW'(nr_q[RoundStages-1]) + RoundBase);
    g_round = (g_half + 1'b1) >> 1;
    if (zero_q[RoundStages-1]) begin
      g_d = '0;
    end else if (g_round > GProdW'(SlopeMax)) begin
      g_d = SlopeMax;
    end else begin
      g_d = SlopeW'(g_round);
    end
  end

  always_ff @(posedge clk_i) begin
    gp_q <= gp_d;
    g_q  <= g_d;
  end

  assign g_o = g_q;

  `GCT_ASSERT(radius_normalized, valid1_q && !zero_q[0] |-> dr1_q[MantW-1])
  `GCT_ASSERT_INIT(slope_latency, SlopeStages == 8)

endmodule
