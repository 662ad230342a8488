`include "gct_assert.svh"

module gct_kf_asin
  import gct_pkg::*;
  import gct_kf_pkg::*;
#(
    localparam int unsigned AW = ParW,
    localparam int unsigned RatioW = 20
) (
    input  logic                     clk_i,
    input  logic signed [    AW-1:0] arg_i,
    output logic        [RatioW-1:0] ratio_o
);

  localparam int unsigned SqProdW = 2 * AW;
  // A can reach -2^17 after its saturation, so q takes one bit more than in the prompt series
  localparam int unsigned SqW = 2 * AW - 1 - SqShift;
  localparam int unsigned SeriesW = RatioW - 1;
  localparam int unsigned SeriesSumW = RatioW + SeriesShift;

  localparam logic signed [SqProdW-1:0] SqRound = SqProdW'(1) <<< (SqShift - 1);
  localparam logic [SeriesSumW-1:0] SeriesRound = SeriesSumW'(1) << (SeriesShift - 1);
  localparam logic [SeriesSumW-1:0] RatioOne = SeriesSumW'(1) << RatioShift;
  localparam logic [SeriesSumW-1:0] Horner2Bias =
      (SeriesSumW'(AsinCoef4) << SeriesShift) + SeriesRound;
  localparam logic [SeriesSumW-1:0] Horner1Bias =
      (SeriesSumW'(AsinCoef2) << SeriesShift) + SeriesRound;
  localparam logic [SeriesSumW-1:0] RatioBias = (RatioOne << SeriesShift) + SeriesRound;

  // q
  logic signed [SqProdW-1:0] sq_sum;
  logic [SqW-1:0] sq_d, sq_q, sq2_q, sq3_q;

  always_comb begin
    sq_sum = SqProdW'(arg_i) * SqProdW'(arg_i) + SqRound;
    sq_d   = SqW'(sq_sum >>> SqShift);
  end

  // h2 plus the coefficient of a^4, h1 plus that of a^2, and 2^18 + w
  logic [SeriesSumW-1:0] horner2_sum, horner1_sum, ratio_sum;
  logic [SeriesW-1:0] horner2_q, horner1_q;
  logic [RatioW-1:0] ratio_q;

  always_comb begin
    horner2_sum = SeriesSumW'(AsinCoef6) * SeriesSumW'(sq_q) + Horner2Bias;
    horner1_sum = SeriesSumW'(horner2_q) * SeriesSumW'(sq2_q) + Horner1Bias;
    ratio_sum   = SeriesSumW'(horner1_q) * SeriesSumW'(sq3_q) + RatioBias;
  end

  always_ff @(posedge clk_i) begin
    sq_q <= sq_d;
    horner2_q <= SeriesW'(horner2_sum >> SeriesShift);
    sq2_q <= sq_q;
    horner1_q <= SeriesW'(horner1_sum >> SeriesShift);
    sq3_q <= sq2_q;
    ratio_q <= RatioW'(ratio_sum >> SeriesShift);
  end

  assign ratio_o = ratio_q;

  `GCT_ASSERT_INIT(series_width, SeriesW == 19)

endmodule
