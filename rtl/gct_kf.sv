`include "gct_assert.svh"

module gct_kf #(
    parameter int unsigned NumLanes = gct_pkg::NumLanes,
    parameter int unsigned NumPar = gct_kf_pkg::NumPar,
    parameter type fit_in_t = gct_pkg::fit_wr_t,
    parameter type fit_out_t = gct_pkg::fitted_t
) (
    input  logic               clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the asynchronous reset in their disable clause
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  gct_pkg::win_t      win_fit_i,
    input  gct_pkg::const_wr_t const_wr_i,
    input  fit_in_t            fit_wr_i    [NumLanes],
    input  gct_pkg::fit_rd_t   ft_rd_i     [       2][NumLanes],
    output fit_out_t           ft_rd_data_o[       2][NumLanes]
);

  // table writes, registered once more for the fan-out to the lanes
  gct_pkg::const_wr_t const_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_wr_q <= '0;
    end else begin
      const_wr_q <= const_wr_i;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    gct_pkg::fit_rd_t rd[2];
    fit_out_t rd_data[2];

    assign rd[0] = ft_rd_i[0][lane];
    assign rd[1] = ft_rd_i[1][lane];
    assign ft_rd_data_o[0][lane] = rd_data[0];
    assign ft_rd_data_o[1][lane] = rd_data[1];

    gct_kf_lane #(
        .NumPar   (NumPar),
        .fit_in_t (fit_in_t),
        .fit_out_t(fit_out_t)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .win_fit_i   (win_fit_i),
        .const_wr_i  (const_wr_q),
        .fit_wr_i    (fit_wr_i[lane]),
        .ft_rd_i     (rd),
        .ft_rd_data_o(rd_data)
    );
  end

  `GCT_ASSERT_INIT(lanes_in_range, NumLanes >= 1 && NumLanes <= gct_pkg::NumRegions)
  `GCT_ASSERT(fit_start_has_descriptor, win_fit_i.start |-> !$isunknown(win_fit_i.desc.number))

endmodule
