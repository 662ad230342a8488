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
fitted_t                           ft_rd_data     [Lanes];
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
    .ft_rd_data_i     (ft_rd_data),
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
