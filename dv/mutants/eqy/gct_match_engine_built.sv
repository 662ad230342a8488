module gct_match_engine_built
  import gct_pkg::*;
#(
    localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                              load_i,
    input logic                                              ld_page_i,
    input logic  [       RegionW-1:0]                        ld_region_i,
    input logic  [               2:0]                        ld_stype_i,
    input logic  [         PassW-1:0]                        ld_pass_i,
    input logic  [  SeedsPerPass-1:0]                        ld_seeds_i,
    input seed_t [  SeedsPerPass-1:0]                        ld_seed_i,
    input logic  [  SeedsPerPass-1:0][NumLayers-1:0][ParW-1:0] ld_phi_i,
    input logic  [  SeedsPerPass-1:0][NumLayers-1:0][ParW-1:0] ld_z_i,
    input logic  [     NumLayers-1:0][WindowW-1:0]           ld_win_phi_i,
    input logic  [     NumLayers-1:0][WindowW-1:0]           ld_win_z_i,
    input logic  [               2:0]                        ld_min_layers_i,

    input mem_stream_t stream_i[NumRegions*MemsPerRegion],

    output logic                     done_o,
    output logic                     done_page_o,
    output logic  [     RegionW-1:0] done_region_o,
    output logic  [       TypeW-1:0] done_stype_o,
    output logic  [       PassW-1:0] done_pass_o,
    output logic  [SeedsPerPass-1:0] done_seeds_o,
    output cand_t [SeedsPerPass-1:0] done_cand_o
);

  // reset is asserted in the first cycle of every trace
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  logic                     done;
  logic                     done_page;
  logic  [     RegionW-1:0] done_region;
  logic  [       TypeW-1:0] done_stype;
  logic  [       PassW-1:0] done_pass;
  logic  [SeedsPerPass-1:0] done_seeds;
  cand_t [SeedsPerPass-1:0] done_cand;

  // the arbiter grants built types only, which are 0 to 7 in the prompt build
  gct_match_engine #(
      .NumRegions(NumRegions),
      .NumTypes  (NumSeedTypes)
  ) u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni && started_q),
      .load_i         (load_i),
      .ld_page_i      (ld_page_i),
      .ld_region_i    (ld_region_i),
      .ld_stype_i     (TypeW'(ld_stype_i)),
      .ld_pass_i      (ld_pass_i),
      .ld_seeds_i     (ld_seeds_i),
      .ld_seed_i      (ld_seed_i),
      .ld_phi_i       (ld_phi_i),
      .ld_z_i         (ld_z_i),
      .ld_win_phi_i   (ld_win_phi_i),
      .ld_win_z_i     (ld_win_z_i),
      .ld_min_layers_i(ld_min_layers_i),
      .stream_i       (stream_i),
      .done_o         (done),
      .done_page_o    (done_page),
      .done_region_o  (done_region),
      .done_stype_o   (done_stype),
      .done_pass_o    (done_pass),
      .done_seeds_o   (done_seeds),
      .done_cand_o    (done_cand)
  );

  // the result bus of the engine array takes the fields only with done high
  assign done_o        = done;
  assign done_page_o   = done && done_page;
  assign done_region_o = done ? done_region : '0;
  assign done_stype_o  = done ? done_stype : '0;
  assign done_pass_o   = done ? done_pass : '0;
  assign done_seeds_o  = done ? done_seeds : '0;
  assign done_cand_o   = done ? done_cand : '0;

endmodule
