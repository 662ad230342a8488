`include "gct_assert.svh"

module gct_kf_update
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  const_wr_t                 const_wr_i,
    input  kf_ctl_t                   ctl_i,
    input  kf_ctx_t                   ctx_i,
    input  logic                      hit_i,
    input  logic        [RadiusW-1:0] r_i,
    input  logic signed [   ResW-1:0] m1_i,
    input  logic signed [   ResW-1:0] m2_i,
    input  logic        [   CovW-1:0] var_phi_i,
    input  logic        [   CovW-1:0] var_z_i,
    output kf_ctl_t                   ctl_pre_o,
    output kf_ctl_t                   ctl_o,
    output kf_ctx_t                   ctx_o,
    output logic        [  Chi2W-1:0] chi2_o
);

  localparam int unsigned PredictOut = EntryStages + PredictStages;
  localparam int unsigned ResidualOut = EntryStages + ResidualStages;
  localparam int unsigned RecipOut = PredictOut + RecipStages;
  localparam int unsigned GainOut = RecipOut + GainStages;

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

  // residual, P H^T and S
  logic signed [ResW-1:0] e1_9, e2_9;
  kf_col_t c1_5, c2_5;
  logic signed [CovW-1:0] s11_5, s12_5, s22_5;

  gct_kf_predict u_predict (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (ctl_i.valid),
      .x_i      (ctx_i.x),
      .cov_i    (ctx_i.cov),
      .r_i      (r_i),
      .m1_i     (m1_i),
      .m2_i     (m2_i),
      .var_phi_i(var_phi_i),
      .var_z_i  (var_z_i),
      .e1_o     (e1_9),
      .e2_o     (e2_9),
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
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .const_wr_i(const_wr_i),
      .valid_i (ctl_q[PredictOut].valid),
      .bank_i  (ctl_q[PredictOut].bank),
      .s11_i   (s11_5),
      .s12_i   (s12_5),
      .s22_i   (s22_5),
      .det_ok_o(det_ok_14),
      .n_o     (n_14),
      .y1_o    (y1_14),
      .am_o    (am_14),
      .f_o     (f_14)
  );

  kf_col_t c1_14, c2_14;
  logic signed [ResW-1:0] e1_14, e2_14;

  gct_kf_delay #(
      .Width(2 * NumPar * CovW),
      .Depth(RecipStages)
  ) u_col_delay (
      .clk_i (clk_i),
      .data_i({c1_5, c2_5}),
      .data_o({c1_14, c2_14})
  );

  gct_kf_delay #(
      .Width(2 * ResW),
      .Depth(RecipOut - ResidualOut)
  ) u_residual_delay (
      .clk_i (clk_i),
      .data_i({e1_9, e2_9}),
      .data_o({e1_14, e2_14})
  );

  // gain and w
  logic [NumPar-1:0][GainW-1:0] k1_20, k2_20;
  logic signed [WvecW-1:0] w1_20, w2_20;
  kf_col_t c1_20, c2_20;
  logic signed [ResW-1:0] e1_20, e2_20;

  gct_kf_gain u_gain (
      .clk_i(clk_i),
      .n_i  (n_14),
      .y1_i (y1_14),
      .am_i (am_14),
      .f_i  (f_14),
      .c1_i (c1_14),
      .c2_i (c2_14),
      .e1_i (e1_14),
      .e2_i (e2_14),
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
  kf_ctx_t ctx_20;
  logic hit_20;
  logic det_ok_20;

  gct_kf_delay #(
      .Width($bits(kf_ctx_t) + 1),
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
  // verilator lint_off UNUSEDSIGNAL
  // the state one stage early feeds the residual of the five-parameter fit only
  kf_par_t x_pre;
  // verilator lint_on UNUSEDSIGNAL

  gct_kf_commit u_commit (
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
      .x_pre_o (x_pre),
      .chi2_o  (chi2_o)
  );

  assign ctl_pre_o = ctl_q[UpdateStages-1];
  assign ctl_o = ctl_q[UpdateStages];

  `GCT_ASSERT_INIT(ring_matches_pipeline, UpdateStages == RingDepth)
  `GCT_ASSERT_INIT(residual_before_gain, ResidualOut < RecipOut)
  `GCT_ASSERT(hit_needs_live_thread, ctl_i.valid && hit_i |-> ctl_i.live)

endmodule
