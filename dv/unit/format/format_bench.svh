// verilog_syntax: parse-as-module-body
logic clk = 1'b0;
logic rst_n = 1'b0;

always #5 clk = ~clk;

// dut
win_t                              win_format;
win_t                              win_emit;
const_bank_t                       cfg            [    2];
const_wr_t const_wr;
logic      const_idle;

tb_const_bus u_const_bus (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .banks_i   (cfg),
    .win_start_i(win_format.start),
    .win_bank_i (win_format.desc.bank),
    .const_wr_o(const_wr),
    .idle_o    (const_idle),
    .bank_idle_o()
);

logic                              keep_valid;
logic         [          EvtW-1:0] keep_event;
logic         [ThreadsPerLane-1:0] keep           [Lanes];
fit_rd_t                           ft_rd          [Lanes];
// the bench side holds the tracks of the displaced build, and the prompt build drops d0
fitted5_t                          ft_rd_data     [Lanes];
logic         [          EvtW-1:0] sum_event;
trunc_flags_t                      sum_flags;
logic                              tvalid;
logic                              tready;
logic         [        TrackW-1:0] tdata;
logic                              tlast;
logic                              rpt_valid;
logic         [          EvtW-1:0] rpt_event;
logic         [               6:0] rpt_region_drop[Lanes];
logic         [               6:0] rpt_overflow;
logic         [               6:0] rpt_count;
logic                              rpt_page_drop;

function automatic fitted5_t widen_track(input fitted_t track);
  return '{
      valid: track.valid,
      cid: track.cid,
      par: '{
          rinv: track.par.rinv,
          phi0: track.par.phi0,
          tanl: track.par.tanl,
          z0: track.par.z0,
          d0: '0
      },
      chi2: track.chi2,
      chi2_layer: track.chi2_layer,
      hit: track.hit,
      origin: track.origin
  };
endfunction

// FitD0 is set by the bench that includes this file
if (FitD0) begin : g_dut
  // the displaced build passes its records between units as vectors of their width
  typedef logic [$bits(fitted5_t)-1:0] track_vec_t;

  track_vec_t track[Lanes];

  always_comb begin
    for (int r = 0; r < Lanes; r++) begin
      track[r] = ft_rd_data[r];
    end
  end

  gct_format #(
      .NumLanes (Lanes),
      .fit_out_t(track_vec_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .win_format_i     (win_format),
      .win_emit_i       (win_emit),
      .const_wr_i       (const_wr),
      .keep_valid_i     (keep_valid),
      .keep_event_i     (keep_event),
      .keep_i           (keep),
      .ft_rd_o          (ft_rd),
      .ft_rd_data_i     (track),
      .sum_event_o      (sum_event),
      .sum_flags_i      (sum_flags),
      .trk_tvalid_o     (tvalid),
      .trk_tready_i     (tready),
      .trk_tdata_o      (tdata),
      .trk_tlast_o      (tlast),
      .rpt_valid_o      (rpt_valid),
      .rpt_event_o      (rpt_event),
      .rpt_region_drop_o(rpt_region_drop),
      .rpt_overflow_o   (rpt_overflow),
      .rpt_count_o      (rpt_count),
      .rpt_page_drop_o  (rpt_page_drop)
  );
end else begin : g_dut
  fitted_t track[Lanes];

  always_comb begin
    for (int r = 0; r < Lanes; r++) begin
      track[r] = '{
          valid: ft_rd_data[r].valid,
          cid: ft_rd_data[r].cid,
          par: '{
              rinv: ft_rd_data[r].par.rinv,
              phi0: ft_rd_data[r].par.phi0,
              tanl: ft_rd_data[r].par.tanl,
              z0: ft_rd_data[r].par.z0
          },
          chi2: ft_rd_data[r].chi2,
          chi2_layer: ft_rd_data[r].chi2_layer,
          hit: ft_rd_data[r].hit,
          origin: ft_rd_data[r].origin
      };
    end
  end

  gct_format #(
      .NumLanes(Lanes)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .win_format_i     (win_format),
      .win_emit_i       (win_emit),
      .const_wr_i       (const_wr),
      .keep_valid_i     (keep_valid),
      .keep_event_i     (keep_event),
      .keep_i           (keep),
      .ft_rd_o          (ft_rd),
      .ft_rd_data_i     (track),
      .sum_event_o      (sum_event),
      .sum_flags_i      (sum_flags),
      .trk_tvalid_o     (tvalid),
      .trk_tready_i     (tready),
      .trk_tdata_o      (tdata),
      .trk_tlast_o      (tlast),
      .rpt_valid_o      (rpt_valid),
      .rpt_event_o      (rpt_event),
      .rpt_region_drop_o(rpt_region_drop),
      .rpt_overflow_o   (rpt_overflow),
      .rpt_count_o      (rpt_count),
      .rpt_page_drop_o  (rpt_page_drop)
  );
end

int errors = 0;

task automatic fail(input string what);
  $display("FAIL %s", what);
  errors++;
  $fatal(1, "FAIL %s", what);
endtask

int cycle = 0;
fit_rd_t rd_pipe[ReadLatency][Lanes];

always @(negedge clk) begin
  cycle <= cycle + 1;
  if (cycle > Watchdog) begin
    fail("watchdog");
  end
end

// idle fitted-track reads, then reset released on the third falling edge
task automatic release_reset();
  for (int r = 0; r < n_lanes; r++) begin
    keep[r] = '0;
    ft_rd_data[r] = '0;
    rd_pipe[0][r] = '0;
    rd_pipe[1][r] = '0;
  end
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
endtask
