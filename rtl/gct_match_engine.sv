`include "gct_assert.svh"

module gct_match_engine
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the engine array is built at reduced sizes from the same parameters
    parameter int unsigned NumRegions = 8,
    // verilator lint_on VARHIDDEN
    parameter int unsigned NumTypes = NumSeedTypes,
    parameter int unsigned NumProj = NumLayers,
    parameter logic [NumProj-1:0][LayerW-1:0] ProjList = {3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0},
    localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // pass load
    input logic                                            load_i,
    input logic                                            ld_page_i,
    input logic  [     RegionW-1:0]                        ld_region_i,
    input logic  [       TypeW-1:0]                        ld_stype_i,
    input logic  [       PassW-1:0]                        ld_pass_i,
    input logic  [SeedsPerPass-1:0]                        ld_seeds_i,
    input seed3_t [SeedsPerPass-1:0]                       ld_seed_i,
    input logic  [SeedsPerPass-1:0][NumProj-1:0][ParW-1:0] ld_phi_i,
    input logic  [SeedsPerPass-1:0][NumProj-1:0][ParW-1:0] ld_z_i,
    input logic  [     NumProj-1:0][WindowW-1:0]           ld_win_phi_i,
    input logic  [     NumProj-1:0][WindowW-1:0]           ld_win_z_i,
    input logic  [             2:0]                        ld_min_layers_i,

    input mem_stream_t stream_i[NumRegions*MemsPerRegion],

    // finished pass
    output logic                     done_o,
    output logic                     done_page_o,
    output logic  [     RegionW-1:0] done_region_o,
    output logic  [       TypeW-1:0] done_stype_o,
    output logic  [       PassW-1:0] done_pass_o,
    output logic  [SeedsPerPass-1:0] done_seeds_o,
    output cand5_t [SeedsPerPass-1:0] done_cand_o
);

  localparam int unsigned PassBitW = $clog2(SeedsPerPass);
  localparam int unsigned BankW = $clog2(MemBanks);
  localparam int unsigned RowCntW = $clog2(PassCycles);
  localparam int unsigned LayerCntW = $clog2(NumLayers + 1);
  localparam bit Triplets = NumTypes > FirstTripletType;
  localparam int unsigned SeedMems = Triplets ? 3 : 2;

  function automatic logic proj_mem_used(int unsigned mem);
    for (int i = 0; i < NumProj; i++) begin
      if (32'(mem_of_layer(
              ProjList[i], 1'b0
          )) == mem || 32'(mem_of_layer(
              ProjList[i], 1'b1
          )) == mem) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // memory of the seed's inner (0), outer (1) and third (2) stub
  function automatic int unsigned seed_mem(int unsigned stype, int unsigned which);
    logic [LayerW-1:0] layer;
    layer = (which == 0) ? SeedLayers[stype].inner
          : (which == 1) ? SeedLayers[stype].outer : SeedLayers[stype].third;
    return 32'(mem_of_layer(layer, SeedLayers[stype].half == HalfPlus));
  endfunction

  // pass registers
  logic                                            page_q;
  logic  [     RegionW-1:0]                        region_q;
  logic  [       TypeW-1:0]                        stype_q;
  logic  [       PassW-1:0]                        pass_q;
  logic  [SeedsPerPass-1:0]                        seeds_q;
  seed_t  [SeedsPerPass-1:0]                       seed_q;
  logic  [SeedsPerPass-1:0][NumProj-1:0][ParW-1:0] phi_q;
  logic  [SeedsPerPass-1:0][NumProj-1:0][ParW-1:0] z_q;
  logic  [     NumProj-1:0][WindowW-1:0]           win_phi_q;
  logic  [     NumProj-1:0][WindowW-1:0]           win_z_q;
  logic  [             2:0]                        min_layers_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q       <= 1'b0;
      region_q     <= '0;
      stype_q      <= '0;
      pass_q       <= '0;
      seeds_q      <= '0;
      min_layers_q <= '0;
    end else if (load_i) begin
      page_q       <= ld_page_i;
      region_q     <= ld_region_i;
      stype_q      <= ld_stype_i;
      pass_q       <= ld_pass_i;
      seeds_q      <= ld_seeds_i;
      min_layers_q <= ld_min_layers_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int k = 0; k < SeedsPerPass; k++) begin
        seed_q[k] <= seed_of(ld_seed_i[k]);
      end
      phi_q     <= ld_phi_i;
      z_q       <= ld_z_i;
      win_phi_q <= ld_win_phi_i;
      win_z_q   <= ld_win_z_i;
    end
  end

  // row sequencing
  logic               x_active_q;
  logic [RowCntW-1:0] x_row_cnt_q;
  logic               x_last;
  logic               y_valid_q;
  logic               y_first_q;
  logic               y_last_q;
  logic               done_q;

  assign x_last = x_active_q && x_row_cnt_q == RowCntW'(PassCycles - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_active_q  <= 1'b0;
      x_row_cnt_q <= '0;
      y_valid_q   <= 1'b0;
      y_first_q   <= 1'b0;
      y_last_q    <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      if (load_i) begin
        x_active_q  <= 1'b1;
        x_row_cnt_q <= '0;
      end else if (x_active_q) begin
        x_active_q  <= !x_last;
        x_row_cnt_q <= x_row_cnt_q + 1'b1;
      end
      y_valid_q <= x_active_q;
      y_first_q <= x_active_q && x_row_cnt_q == '0;
      y_last_q  <= x_last;
      done_q    <= y_valid_q && y_last_q;
    end
  end

  // d0 and the third stub address of a triplet seed, with no flops in the prompt build
  logic [SeedsPerPass-1:0][AddrW-1:0] third_q;
  logic signed [SeedsPerPass-1:0][D0W-1:0] done_d0;

  if (Triplets) begin : g_triplet_seed
    logic signed [SeedsPerPass-1:0][D0W-1:0] d0_q;
    logic signed [SeedsPerPass-1:0][D0W-1:0] done_d0_q;

    always_ff @(posedge clk_i) begin
      if (load_i) begin
        for (int k = 0; k < SeedsPerPass; k++) begin
          third_q[k] <= ld_seed_i[k].third_addr;
          d0_q[k]    <= ld_seed_i[k].par.d0;
        end
      end
      if (x_last) begin
        done_d0_q <= d0_q;
      end
    end

    assign done_d0 = done_d0_q;
  end else begin : g_pair_seed
    assign third_q = '0;
    assign done_d0 = '0;
  end

  // region rows, registered once for the compare stage and again for the select stage
  logic [RegionW-1:0] region_sel;
  logic [  TypeW-1:0] stype_sel;
  logic               x_next;

  assign region_sel = load_i ? ld_region_i : region_q;
  assign stype_sel  = load_i ? ld_stype_i : stype_q;
  assign x_next     = load_i || (x_active_q && !x_last);

  mem_stream_t                x_row_q  [MemsPerRegion];
  logic        [    RowW-1:0] y_index_q[MemsPerRegion];
  stub_t       [MemBanks-1:0] y_entry_q[MemsPerRegion];

  for (genvar m = 0; m < MemsPerRegion; m++) begin : g_proj_row
    if (proj_mem_used(m)) begin : g_used
      mem_stream_t row_d;

      always_comb begin
        row_d = '0;
        for (int r = 0; r < NumRegions; r++) begin
          if (region_sel == RegionW'(r)) begin
            row_d = stream_i[r*MemsPerRegion+m];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (x_next) begin
          x_row_q[m] <= row_d;
        end
        if (x_active_q) begin
          y_index_q[m] <= x_row_q[m].row;
          y_entry_q[m] <= x_row_q[m].entry;
        end
      end

      `GCT_ASSERT(rows_streamed, x_active_q |-> x_row_q[m].valid)
    end else begin : g_unused
      assign x_row_q[m]   = '0;
      assign y_index_q[m] = '0;
      assign y_entry_q[m] = '0;
    end
  end

  // rows of the seed's own memories, the third one for the triplet types
  mem_stream_t                seed_row_d    [SeedMems];
  mem_stream_t                seed_x_row_q  [SeedMems];
  stub_t       [MemBanks-1:0] seed_y_entry_q[SeedMems];

  always_comb begin
    for (int o = 0; o < SeedMems; o++) begin
      seed_row_d[o] = '0;
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          if (region_sel == RegionW'(r) && stype_sel == TypeW'(s)) begin
            seed_row_d[o] = stream_i[r*MemsPerRegion+seed_mem(s, o)];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < SeedMems; o++) begin
      if (x_next) begin
        seed_x_row_q[o] <= seed_row_d[o];
      end
      if (x_active_q) begin
        seed_y_entry_q[o] <= seed_x_row_q[o].entry;
      end
    end
  end

  // seed stubs, captured by address
  logic  [SeedsPerPass-1:0][SeedMems-1:0][MemBanks-1:0] seed_hit_d;
  logic  [SeedsPerPass-1:0][SeedMems-1:0][MemBanks-1:0] seed_hit_q;
  stub_t [SeedsPerPass-1:0][SeedMems-1:0]               seed_stub_q;

  always_comb begin
    for (int k = 0; k < SeedsPerPass; k++) begin
      for (int b = 0; b < MemBanks; b++) begin
        seed_hit_d[k][0][b] = {seed_x_row_q[0].row, BankW'(b)} == seed_q[k].inner_addr;
        seed_hit_d[k][1][b] = {seed_x_row_q[1].row, BankW'(b)} == seed_q[k].outer_addr;
        if (Triplets) begin
          seed_hit_d[k][SeedMems-1][b] =
              {seed_x_row_q[SeedMems-1].row, BankW'(b)} == third_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_hit_q <= '0;
    end else begin
      seed_hit_q <= seed_hit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (y_valid_q) begin
      for (int k = 0; k < SeedsPerPass; k++) begin
        for (int o = 0; o < SeedMems; o++) begin
          if (y_first_q) begin
            seed_stub_q[k][o] <= '0;
          end
          for (int b = 0; b < MemBanks; b++) begin
            if (seed_hit_q[k][o][b]) begin
              seed_stub_q[k][o] <= seed_y_entry_q[o][b];
            end
          end
        end
      end
    end
  end

  // compare lanes, one per seed and projection layer
  logic  [SeedsPerPass-1:0][NumProj-1:0] best_valid;
  stub_t [SeedsPerPass-1:0][NumProj-1:0] best_stub;

  for (genvar k = 0; k < SeedsPerPass; k++) begin : g_seed
    for (genvar i = 0; i < NumProj; i++) begin : g_proj
      localparam int unsigned MinusMem = 32'(mem_of_layer(ProjList[i], 1'b0));
      localparam int unsigned PlusMem = 32'(mem_of_layer(ProjList[i], 1'b1));

      // an l1 or l2 projection picks its half from the sign of z, so the select stage keeps
      // the choice of the compare stage
      logic                       plus_x;
      logic                       plus_y_q;
      mem_stream_t                x_row;
      logic        [    RowW-1:0] y_index;
      stub_t       [MemBanks-1:0] y_entry;

      assign plus_x  = !z_q[k][i][ParW-1];
      assign x_row   = plus_x ? x_row_q[PlusMem] : x_row_q[MinusMem];
      assign y_index = plus_y_q ? y_index_q[PlusMem] : y_index_q[MinusMem];
      assign y_entry = plus_y_q ? y_entry_q[PlusMem] : y_entry_q[MinusMem];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          plus_y_q <= 1'b0;
        end else begin
          plus_y_q <= plus_x;
        end
      end

      gct_match_lane u_lane (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .x_row_i     (x_row),
          .x_phi_i     ($signed(phi_q[k][i])),
          .x_z_i       ($signed(z_q[k][i])),
          .x_win_phi_i (win_phi_q[i]),
          .x_win_z_i   (win_z_q[i]),
          .y_valid_i   (y_valid_q),
          .y_first_i   (y_first_q),
          .y_row_i     (y_index),
          .y_entry_i   (y_entry),
          .best_valid_o(best_valid[k][i]),
          .best_stub_o (best_stub[k][i])
      );
    end
  end

  // layers of the pass type, searched over the built types only, because a register outside
  // them would index past the table
  logic [NumLayers-1:0] type_proj;
  logic [NumLayers-1:0] type_inner;
  logic [NumLayers-1:0] type_outer;
  // verilator lint_off UNUSEDSIGNAL
  // the prompt build has no triplet type
  logic [NumLayers-1:0] type_third;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    type_proj  = '0;
    type_inner = '0;
    type_outer = '0;
    type_third = '0;
    for (int s = 0; s < NumTypes; s++) begin
      if (stype_q == TypeW'(s)) begin
        type_proj  = SeedLayers[s].proj;
        type_inner = NumLayers'(1) << SeedLayers[s].inner;
        type_outer = NumLayers'(1) << SeedLayers[s].outer;
        if (SeedLayers[s].triplet) begin
          type_third = NumLayers'(1) << SeedLayers[s].third;
        end
      end
    end
  end

  // pass data kept for the result, because the next pass loads in the last row cycle
  logic                      done_page_q;
  logic   [     RegionW-1:0] done_region_q;
  logic   [       TypeW-1:0] done_stype_q;
  logic   [       PassW-1:0] done_pass_q;
  logic   [SeedsPerPass-1:0] done_seeds_q;
  helix_t [SeedsPerPass-1:0] done_par_q;
  logic   [             2:0] done_min_layers_q;
  logic   [   NumLayers-1:0] done_proj_q;
  logic   [   NumLayers-1:0] done_inner_q;
  logic   [   NumLayers-1:0] done_outer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_page_q       <= 1'b0;
      done_region_q     <= '0;
      done_stype_q      <= '0;
      done_pass_q       <= '0;
      done_seeds_q      <= '0;
      done_min_layers_q <= '0;
      done_proj_q       <= '0;
      done_inner_q      <= '0;
      done_outer_q      <= '0;
    end else if (x_last) begin
      done_page_q       <= page_q;
      done_region_q     <= region_q;
      done_stype_q      <= stype_q;
      done_pass_q       <= pass_q;
      done_seeds_q      <= seeds_q;
      done_min_layers_q <= min_layers_q;
      done_proj_q       <= type_proj;
      done_inner_q      <= type_inner;
      done_outer_q      <= type_outer;
    end
  end

  logic [NumLayers-1:0] done_third_q;

  if (Triplets) begin : g_third_layer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_third_q <= '0;
      end else if (x_last) begin
        done_third_q <= type_third;
      end
    end
  end else begin : g_no_third_layer
    assign done_third_q = '0;
  end

  always_ff @(posedge clk_i) begin
    if (x_last) begin
      for (int k = 0; k < SeedsPerPass; k++) begin
        done_par_q[k] <= seed_q[k].par;
      end
    end
  end

  // candidates, the seed's own stubs in its two layers
  always_comb begin
    for (int k = 0; k < SeedsPerPass; k++) begin
      logic [NumLayers-1:0] matched;
      logic [LayerCntW-1:0] count;

      matched = '0;
      count = '0;
      done_cand_o[k] = '0;
      for (int i = 0; i < NumProj; i++) begin
        if (best_valid[k][i] && done_proj_q[ProjList[i]]) begin
          matched[ProjList[i]] = 1'b1;
          count += 1'b1;
          done_cand_o[k].stub[ProjList[i]] = best_stub[k][i];
        end
      end
      for (int l = 0; l < NumLayers; l++) begin
        if (done_inner_q[l]) begin
          done_cand_o[k].stub[l] = seed_stub_q[k][0];
        end
        if (done_outer_q[l]) begin
          done_cand_o[k].stub[l] = seed_stub_q[k][1];
        end
        if (done_third_q[l]) begin
          done_cand_o[k].stub[l] = seed_stub_q[k][SeedMems-1];
        end
      end

      done_cand_o[k].valid = done_seeds_q[k] && count >= LayerCntW'(done_min_layers_q);
      done_cand_o[k].cid.region = done_region_q;
      done_cand_o[k].cid.stype = done_stype_q;
      done_cand_o[k].cid.index = {done_pass_q, PassBitW'(k)};
      done_cand_o[k].par = {done_par_q[k], done_d0[k]};
      done_cand_o[k].hit = matched | done_inner_q | done_outer_q | done_third_q;
    end
  end

  assign done_o        = done_q;
  assign done_page_o   = done_page_q;
  assign done_region_o = done_region_q;
  assign done_stype_o  = done_stype_q;
  assign done_pass_o   = done_pass_q;
  assign done_seeds_o  = done_seeds_q;

  `GCT_ASSERT(load_after_last_row, load_i |-> !x_active_q || x_last)
  `GCT_ASSERT(load_known_type,
              load_i |-> 32'(ld_stype_i) < NumTypes && 32'(ld_region_i) < NumRegions)
  `GCT_ASSERT(done_known_type, 32'(done_stype_q) < NumTypes && 32'(done_region_q) < NumRegions)
  `GCT_ASSERT(
      done_layers_apart,
      done_o |-> $onehot(done_inner_q) && $onehot(done_outer_q) && $onehot0(done_third_q)
      && ((done_inner_q | done_outer_q | done_third_q) & done_proj_q) == '0
      && (done_inner_q & done_outer_q) == '0
      && (done_third_q & (done_inner_q | done_outer_q)) == '0)
  `GCT_ASSERT_INIT(proj_layers_in_range, NumProj >= 1 && NumProj <= NumLayers)
  `GCT_ASSERT(seed_rows_streamed, x_active_q |-> seed_x_row_q[0].valid && seed_x_row_q[1].valid
                                  && seed_x_row_q[SeedMems-1].valid)

endmodule
