module gct_match_array_written
  import gct_pkg::*;
#(
    localparam int unsigned EngineW = $clog2(NumMatchEngines),
    localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass)
) (
    input logic clk_i,
    input logic rst_ni,

    input seed_rd_t                    grant_i       [GrantsPerCycle],
    input logic     [     EngineW-1:0] grant_engine_i[GrantsPerCycle],
    input logic     [SeedsPerPass-1:0] grant_seeds_i [GrantsPerCycle],
    input seed_t                       seed_i        [GrantsPerCycle][SeedsPerPass],

    input mem_stream_t stream_i[NumRegions*MemsPerRegion],

    input logic [   NumLayers-1:0][  RadiusW-1:0]              radius_i,
    input logic [NumSeedTypes-1:0][NumLayers-1:0][WindowW-1:0] win_phi_i,
    input logic [NumSeedTypes-1:0][NumLayers-1:0][WindowW-1:0] win_z_i,
    input logic [             2:0]                             min_layers_i,

    output logic                     wr_valid_o [GrantsPerCycle],
    output logic                     wr_page_o  [GrantsPerCycle],
    output logic  [     RegionW-1:0] wr_region_o[GrantsPerCycle],
    output logic  [       TypeW-1:0] wr_stype_o [GrantsPerCycle],
    output logic  [       PassW-1:0] wr_pass_o  [GrantsPerCycle],
    output logic  [SeedsPerPass-1:0] wr_seeds_o [GrantsPerCycle],
    output cand_t [SeedsPerPass-1:0] wr_cand_o  [GrantsPerCycle]
);

  // reset is asserted in the first cycle of every trace
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  logic                     wr_valid [GrantsPerCycle];
  logic                     wr_page  [GrantsPerCycle];
  logic  [     RegionW-1:0] wr_region[GrantsPerCycle];
  logic  [       TypeW-1:0] wr_stype [GrantsPerCycle];
  logic  [       PassW-1:0] wr_pass  [GrantsPerCycle];
  logic  [SeedsPerPass-1:0] wr_seeds [GrantsPerCycle];
  cand_t [SeedsPerPass-1:0] wr_cand  [GrantsPerCycle];

  gct_match_array #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumSeedTypes),
      .NumMatchEngines(NumMatchEngines)
  ) u_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni && started_q),
      .grant_i       (grant_i),
      .grant_engine_i(grant_engine_i),
      .grant_seeds_i (grant_seeds_i),
      .seed_i        (seed_i),
      .stream_i      (stream_i),
      .radius_i      (radius_i),
      .win_phi_i     (win_phi_i),
      .win_z_i       (win_z_i),
      .min_layers_i  (min_layers_i),
      .wr_valid_o    (wr_valid),
      .wr_page_o     (wr_page),
      .wr_region_o   (wr_region),
      .wr_stype_o    (wr_stype),
      .wr_pass_o     (wr_pass),
      .wr_seeds_o    (wr_seeds),
      .wr_cand_o     (wr_cand)
  );

  // the candidate buffer reads the fields of a write port only with its valid high
  for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_port
    assign wr_valid_o[p]  = wr_valid[p];
    assign wr_page_o[p]   = wr_valid[p] && wr_page[p];
    assign wr_region_o[p] = wr_valid[p] ? wr_region[p] : '0;
    assign wr_stype_o[p]  = wr_valid[p] ? wr_stype[p] : '0;
    assign wr_pass_o[p]   = wr_valid[p] ? wr_pass[p] : '0;
    assign wr_seeds_o[p]  = wr_valid[p] ? wr_seeds[p] : '0;
    assign wr_cand_o[p]   = wr_valid[p] ? wr_cand[p] : '0;
  end

endmodule
