`include "gct_assert.svh"

module gct_match
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit is built at reduced sizes from the same parameters
    parameter int unsigned NumRegions = 8,
    parameter int unsigned NumTypes = 2,
    parameter int unsigned NumMatchEngines = 16
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // the unit reads the number, bank and valid bit of the descriptor and a few tables of a bank
    input win_t win_match_i,
    input const_bank_t cfg_i[2],
    // verilator lint_on UNUSEDSIGNAL
    input mem_stream_t stream_i[NumRegions*MemsPerRegion],
    input logic [SeedIdxW:0] sb_count_i[SeedPages][NumRegions][NumTypes],
    output seed_rd_t sb_rd_o[GrantsPerCycle],
    input seed_t sb_rd_data_i[GrantsPerCycle][SeedsPerPass],
    input cand_rd_t cb_rd_i[NumRegions],
    output cand_t cb_rd_data_o[NumRegions],
    output logic rpt_valid_o,
    output logic [EvtW-1:0] rpt_event_o,
    output logic [SeedIdxW:0] rpt_trunc_o[NumRegions][NumTypes]
);

  localparam int unsigned EngineW = (NumMatchEngines > 1) ? $clog2(NumMatchEngines) : 1;
  localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass);

  // event of the current window
  logic            start;
  logic            page;
  logic            bank;
  logic [EvtW-1:0] event_q;

  assign start = win_match_i.start && win_match_i.desc.valid;
  assign page  = win_match_i.desc.number[0];
  assign bank  = win_match_i.desc.bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else if (start) begin
      event_q <= win_match_i.desc.number;
    end
  end

  // constants of the event, held for the window
  logic [NumLayers-1:0][  RadiusW-1:0]              radius_q;
  logic [ NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_phi_q;
  logic [ NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_z_q;
  logic [          2:0]                             min_layers_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_layers_q <= '0;
    end else if (start) begin
      min_layers_q <= cfg_i[bank].min_layers;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      radius_q <= cfg_i[bank].radius;
      for (int s = 0; s < NumTypes; s++) begin
        win_phi_q[s] <= cfg_i[bank].win_phi[s];
        win_z_q[s]   <= cfg_i[bank].win_z[s];
      end
    end
  end

  // arbiter
  logic [ SeedIdxW:0]    count  [NumRegions][NumTypes];
  logic [  WeightW-1:0]  weight [NumTypes];
  logic [MatchQuotaW-1:0] quota [NumRegions][NumTypes];
  logic [  EngineW-1:0]  grant_engine[GrantsPerCycle];
  logic [SeedsPerPass-1:0] grant_seeds[GrantsPerCycle];

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        count[r][s] = sb_count_i[page][r][s];
        quota[r][s] = cfg_i[bank].match_quota[r][s];
      end
    end
    for (int s = 0; s < NumTypes; s++) begin
      weight[s] = cfg_i[bank].weight[s];
    end
  end

  gct_match_arb #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .NumMatchEngines(NumMatchEngines)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .page_i        (page),
      .bank_i        (bank),
      .count_i       (count),
      .weight_i      (weight),
      .quota_i       (quota),
      .grant_o       (sb_rd_o),
      .grant_engine_o(grant_engine),
      .grant_seeds_o (grant_seeds),
      .done_o        (rpt_valid_o),
      .trunc_o       (rpt_trunc_o)
  );

  assign rpt_event_o = event_q;

  // match engines
  logic                     wr_valid [GrantsPerCycle];
  logic                     wr_page  [GrantsPerCycle];
  logic  [     RegionW-1:0] wr_region[GrantsPerCycle];
  logic  [       TypeW-1:0] wr_stype [GrantsPerCycle];
  logic  [       PassW-1:0] wr_pass  [GrantsPerCycle];
  logic  [SeedsPerPass-1:0] wr_seeds [GrantsPerCycle];
  cand_t [SeedsPerPass-1:0] wr_cand  [GrantsPerCycle];

  gct_match_array #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .NumMatchEngines(NumMatchEngines)
  ) u_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_i       (sb_rd_o),
      .grant_engine_i(grant_engine),
      .grant_seeds_i (grant_seeds),
      .seed_i        (sb_rd_data_i),
      .stream_i      (stream_i),
      .radius_i      (radius_q),
      .win_phi_i     (win_phi_q),
      .win_z_i       (win_z_q),
      .min_layers_i  (min_layers_q),
      .wr_valid_o    (wr_valid),
      .wr_page_o     (wr_page),
      .wr_region_o   (wr_region),
      .wr_stype_o    (wr_stype),
      .wr_pass_o     (wr_pass),
      .wr_seeds_o    (wr_seeds),
      .wr_cand_o     (wr_cand)
  );

  // candidate buffers
  gct_cand_buf #(
      .NumRegions(NumRegions),
      .NumTypes  (NumTypes)
  ) u_cand_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start),
      .clear_page_i(page),
      .wr_valid_i  (wr_valid),
      .wr_region_i (wr_region),
      .wr_page_i   (wr_page),
      .wr_stype_i  (wr_stype),
      .wr_pass_i   (wr_pass),
      .wr_seeds_i  (wr_seeds),
      .wr_cand_i   (wr_cand),
      .rd_i        (cb_rd_i),
      .rd_data_o   (cb_rd_data_o)
  );

  `GCT_ASSERT(start_has_event, win_match_i.start |-> win_match_i.desc.valid)

endmodule
