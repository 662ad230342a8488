`include "gct_assert.svh"

module gct_kf_update5
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  const_wr_t                 const_wr_i,
    // the thread one stage ahead of its entry, whose control beyond the pass only the
    // assertions read
    // verilator lint_off UNUSEDSIGNAL
    input  kf_ctl_t                   ctl_pre_i,
    // verilator lint_on UNUSEDSIGNAL
    input  kf5_par_t                  x_pre_i,
    input  logic        [RadiusW-1:0] r_pre_i,
    input  logic        [ SlopeW-1:0] g_pre_i,
    input  logic signed [   ResW-1:0] m1_pre_i,
    input  logic signed [   ResW-1:0] m2_pre_i,
    // the thread at its entry
    input  kf_ctl_t                   ctl_i,
    input  kf5_ctx_t                  ctx_i,
    input  logic                      hit_i,
    input  logic        [   CovW-1:0] var_phi_i,
    input  logic        [   CovW-1:0] var_z_i,
    output kf_ctl_t                   ctl_pre_o,
    output kf_ctl_t                   ctl_o,
    output kf5_ctx_t                  ctx_o,
    output logic        [  Chi2W-1:0] chi2_o
);

  localparam int unsigned PredictOut = EntryStages + PredictStages;
  localparam int unsigned RecipOut = PredictOut + RecipStages;
  localparam int unsigned GainOut = RecipOut + GainStages;
  localparam int unsigned ResidualOut = Residual5Stages - 1;

  // thread control, one entry per stage
  kf_ctl_t ctl_q[EntryStages+1:UpdateStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = EntryStages + 1; k <= UpdateStages; k++) begin
        ctl_q[k] <= '0;
      end
    end else begin
      ctl_q[EntryStages+1] <= ctl_i;
      for (int unsigned k = EntryStages + 2; k <= UpdateStages; k++) begin
        ctl_q[k] <= ctl_q[k-1];
      end
    end
  end

  // residual, from the seed or from the state as the commit leaves it
  kf5_par_t ring_x_pre;
  kf5_par_t x_start;
  logic signed [ResW-1:0] e1_16, e2_16;

  assign x_start = (ctl_pre_i.pass == '0) ? x_pre_i : ring_x_pre;

  gct_kf_residual5 u_residual (
      .clk_i(clk_i),
      .x_i  (x_start),
      .r_i  (r_pre_i),
      .g_i  (g_pre_i),
      .m1_i (m1_pre_i),
      .m2_i (m2_pre_i),
      .e1_o (e1_16),
      .e2_o (e2_16)
  );

  // P H^T and S
  logic [RadiusW-1:0] r_0_q, r_1_q;
  logic [SlopeW-1:0] g_0_q, g_1_q;
  kf5_col_t c1_5, c2_5;
  logic signed [CovW-1:0] s11_5, s12_5, s22_5;

  always_ff @(posedge clk_i) begin
    r_0_q <= r_pre_i;
    r_1_q <= r_0_q;
    g_0_q <= g_pre_i;
    g_1_q <= g_0_q;
  end

  gct_kf_cols5 u_cols (
      .clk_i    (clk_i),
      .cov_i    (ctx_i.cov),
      .r_i      (r_1_q),
      .g_i      (g_1_q),
      .var_phi_i(var_phi_i),
      .var_z_i  (var_z_i),
      .c1_o     (c1_5),
      .c2_o     (c2_5),
      .s11_o    (s11_5),
      .s12_o    (s12_5),
      .s22_o    (s22_5)
  );

  // determinant and its reciprocal
  logic det_ok_14;
  logic [LenW-1:0] n_14;
  logic [MantW-1:0] y1_14;
  logic [NumAdj-1:0][MantW-1:0] am_14;
  logic [NumAdj-1:0][ExpW-1:0] f_14;

  gct_kf_recip u_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .valid_i   (ctl_q[PredictOut].valid),
      .bank_i    (ctl_q[PredictOut].bank),
      .s11_i     (s11_5),
      .s12_i     (s12_5),
      .s22_i     (s22_5),
      .det_ok_o  (det_ok_14),
      .n_o       (n_14),
      .y1_o      (y1_14),
      .am_o      (am_14),
      .f_o       (f_14)
  );

  kf5_col_t c1_14, c2_14;

  gct_kf_delay #(
      .Width(2 * NumPar5 * CovW),
      .Depth(RecipStages)
  ) u_col_delay (
      .clk_i (clk_i),
      .data_i({c1_5, c2_5}),
      .data_o({c1_14, c2_14})
  );

  // gain with 17 fractional bits, and w
  logic [NumPar5-1:0][Gain5W-1:0] k1_20, k2_20;
  logic signed [WvecW-1:0] w1_20, w2_20;
  kf5_col_t c1_20, c2_20;
  logic signed [ResW-1:0] e1_20, e2_20;

  gct_kf_gain #(
      .Entries     (NumPar5),
      .KW          (Gain5W),
      .KTermW      (Gain5TermW),
      .KOffset     (Gain5Offset),
      .ResidualWait(0)
  ) u_gain (
      .clk_i(clk_i),
      .n_i  (n_14),
      .y1_i (y1_14),
      .am_i (am_14),
      .f_i  (f_14),
      .c1_i (c1_14),
      .c2_i (c2_14),
      .e1_i (e1_16),
      .e2_i (e2_16),
      .k1_o (k1_20),
      .k2_o (k2_20),
      .w1_o (w1_20),
      .w2_o (w2_20),
      .c1_o (c1_20),
      .c2_o (c2_20),
      .e1_o (e1_20),
      .e2_o (e2_20)
  );

  // context and flags wait for the gain
  kf5_ctx_t ctx_20;
  logic hit_20;
  logic det_ok_20;

  gct_kf_delay #(
      .Width($bits(kf5_ctx_t) + 1),
      .Depth(GainOut - EntryStages)
  ) u_ctx_delay (
      .clk_i (clk_i),
      .data_i({ctx_i, hit_i}),
      .data_o({ctx_20, hit_20})
  );

  gct_kf_delay #(
      .Width(1),
      .Depth(GainStages)
  ) u_det_ok_delay (
      .clk_i (clk_i),
      .data_i(det_ok_14),
      .data_o(det_ok_20)
  );

  // state, covariance and chi-square
  gct_kf_commit #(
      .Entries(NumPar5),
      .Covs   (NumCov5),
      .KW     (Gain5W),
      .KFrac  (Gain5Frac),
      .ctx_t  (kf5_ctx_t)
  ) u_commit (
      .clk_i   (clk_i),
      .ctx_i   (ctx_20),
      .pass_i  (ctl_q[GainOut].pass),
      .hit_i   (hit_20),
      .det_ok_i(det_ok_20),
      .k1_i    (k1_20),
      .k2_i    (k2_20),
      .w1_i    (w1_20),
      .w2_i    (w2_20),
      .c1_i    (c1_20),
      .c2_i    (c2_20),
      .e1_i    (e1_20),
      .e2_i    (e2_20),
      .ctx_o   (ctx_o),
      .x_pre_o (ring_x_pre),
      .chi2_o  (chi2_o)
  );

  assign ctl_pre_o = ctl_q[UpdateStages-1];
  assign ctl_o = ctl_q[UpdateStages];

  `GCT_ASSERT_INIT(ring_matches_pipeline, UpdateStages == RingDepth)
  `GCT_ASSERT_INIT(residual_meets_gain, ResidualOut == RecipOut + 2)
  `GCT_ASSERT(hit_needs_live_thread, ctl_i.valid && hit_i |-> ctl_i.live)
  `GCT_ASSERT(
      residual_starts_from_own_state,
      ctl_pre_i.valid && ctl_pre_i.pass != '0 |-> ctl_q[UpdateStages-1].valid && ctl_q[UpdateStages-1].page == ctl_pre_i.page && ctl_q[UpdateStages-1].slot == ctl_pre_i.slot && ctl_q[UpdateStages-1].pass == ctl_pre_i.pass - 1'b1)

endmodule
