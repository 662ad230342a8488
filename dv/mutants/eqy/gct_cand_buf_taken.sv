module gct_cand_buf_taken
  import gct_pkg::*;
#(
    localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic clear_page_i,

    input logic                     wr_valid_i [GrantsPerCycle],
    input logic  [     RegionW-1:0] wr_region_i[GrantsPerCycle],
    input logic                     wr_page_i  [GrantsPerCycle],
    input logic  [       TypeW-1:0] wr_stype_i [GrantsPerCycle],
    input logic  [       PassW-1:0] wr_pass_i  [GrantsPerCycle],
    input logic  [SeedsPerPass-1:0] wr_seeds_i [GrantsPerCycle],
    input cand_t [SeedsPerPass-1:0] wr_cand_i  [GrantsPerCycle],

    input cand_rd_t rd_i[NumRegions],

    // one port per region, so that each region is proved in its own partition
    output cand_row_t rd_data0_o,
    output cand_row_t rd_data1_o,
    output cand_row_t rd_data2_o,
    output cand_row_t rd_data3_o,
    output cand_row_t rd_data4_o,
    output cand_row_t rd_data5_o,
    output cand_row_t rd_data6_o,
    output cand_row_t rd_data7_o
);

  // reset is asserted in the first cycle of every trace
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = rst_ni && started_q;

  cand_row_t rd_data[NumRegions];
  cand_row_t taken  [NumRegions];

  gct_cand_buf #(
      .NumRegions(NumRegions),
      .NumTypes  (NumSeedTypes)
  ) u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .clear_page_i(clear_page_i),
      .wr_valid_i  (wr_valid_i),
      .wr_region_i (wr_region_i),
      .wr_page_i   (wr_page_i),
      .wr_stype_i  (wr_stype_i),
      .wr_pass_i   (wr_pass_i),
      .wr_seeds_i  (wr_seeds_i),
      .wr_cand_i   (wr_cand_i),
      .rd_i        (rd_i),
      .rd_data_o   (rd_data)
  );

  // admission takes a read word two cycles after its own read, and its read requests
  // reset low with the same reset
  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    logic [1:0] taken_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        taken_q <= '0;
      end else begin
        taken_q <= {taken_q[0], rd_i[r].valid};
      end
    end

    assign taken[r] = taken_q[1] ? rd_data[r] : '0;
  end

  assign rd_data0_o = taken[0];
  assign rd_data1_o = taken[1];
  assign rd_data2_o = taken[2];
  assign rd_data3_o = taken[3];
  assign rd_data4_o = taken[4];
  assign rd_data5_o = taken[5];
  assign rd_data6_o = taken[6];
  assign rd_data7_o = taken[7];

  if (NumRegions != 8) begin : g_regions
    $error("gct_cand_buf_taken has one port for each of eight regions");
  end

endmodule
