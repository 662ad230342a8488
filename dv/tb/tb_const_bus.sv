package tb_const_pkg;

  import gct_pkg::*;

  typedef struct {
    table_e table_id;
    int     rows;
    int     cols;
  } shape_t;

  localparam int NumTables = 19;

  function automatic shape_t shape(int t);
    unique case (t)
      0: return '{TBL_RADIUS, NumLayers, 1};
      1: return '{TBL_EDGE_BAND, 1, 1};
      2: return '{TBL_Z_BAND, 1, 1};
      3: return '{TBL_MIN_LAYERS, 1, 1};
      4: return '{TBL_Q_CHI2_TIGHT, 1, 1};
      5: return '{TBL_Q_CHI2_LOOSE, 1, 1};
      6: return '{TBL_Q_HITS, 1, 1};
      7: return '{TBL_WEIGHT, NumSeedTypesMax, 1};
      8: return '{TBL_CUTS, NumSeedTypesMax, NumCuts};
      9: return '{TBL_GAP_RECIP, NumSeedTypesMax, GapEntries};
      10: return '{TBL_WIN_PHI, NumSeedTypesMax, NumLayers};
      11: return '{TBL_WIN_Z, NumSeedTypesMax, NumLayers};
      12: return '{TBL_MATCH_QUOTA, NumRegions, NumSeedTypesMax};
      13: return '{TBL_FIT_QUOTA, NumRegions, NumSeedTypesMax};
      14: return '{TBL_VAR_PHI, NumLayers, 1};
      15: return '{TBL_VAR_Z, NumLayers, 1};
      16: return '{TBL_COV_INIT, NumSeedTypesMax, NumCovInit};
      17: return '{TBL_REGION_CAP, NumRegions, 1};
      default: return '{TBL_FIT_RECIP, FitRecipEntries, 1};
    endcase
  endfunction

  function automatic logic [ConstDataW-1:0] get(const_bank_t c, table_e t, int o, int i);
    unique case (t)
      TBL_RADIUS: return ConstDataW'(c.radius[o]);
      TBL_EDGE_BAND: return ConstDataW'(c.edge_band);
      TBL_Z_BAND: return ConstDataW'(c.z_band);
      TBL_MIN_LAYERS: return ConstDataW'(c.min_layers);
      TBL_Q_CHI2_TIGHT: return ConstDataW'(c.q_chi2_tight);
      TBL_Q_CHI2_LOOSE: return ConstDataW'(c.q_chi2_loose);
      TBL_Q_HITS: return ConstDataW'(c.q_hits);
      TBL_WEIGHT: return ConstDataW'(c.weight[o]);
      TBL_CUTS: begin
        unique case (i)
          0: return ConstDataW'(c.pair_dphi[o]);
          1: return ConstDataW'(c.pair_dz[o]);
          2: return ConstDataW'(c.gap_base[o]);
          3: return ConstDataW'(c.rinv_max[o]);
          default: return ConstDataW'(c.z0_max[o]);
        endcase
      end
      TBL_GAP_RECIP: return ConstDataW'(c.gap_recip[o][i]);
      TBL_WIN_PHI: return ConstDataW'(c.win_phi[o][i]);
      TBL_WIN_Z: return ConstDataW'(c.win_z[o][i]);
      TBL_MATCH_QUOTA: return ConstDataW'(c.match_quota[o][i]);
      TBL_FIT_QUOTA: return ConstDataW'(c.fit_quota[o][i]);
      TBL_VAR_PHI: return ConstDataW'(c.var_phi[o]);
      TBL_VAR_Z: return ConstDataW'(c.var_z[o]);
      TBL_COV_INIT: return ConstDataW'(c.cov_init[o][i]);
      TBL_REGION_CAP: return ConstDataW'(c.region_cap[o]);
      TBL_FIT_RECIP: return ConstDataW'(c.fit_recip[o]);
      default: return '0;
    endcase
  endfunction

  function automatic void put(inout const_bank_t c, input table_e t, input int o, input int i,
                              input logic [ConstDataW-1:0] value);
    unique case (t)
      TBL_RADIUS: c.radius[o] = RadiusW'(value);
      TBL_EDGE_BAND: c.edge_band = (PhiLocalW - 1)'(value);
      TBL_Z_BAND: c.z_band = (ZW - 1)'(value);
      TBL_MIN_LAYERS: c.min_layers = 3'(value);
      TBL_Q_CHI2_TIGHT: c.q_chi2_tight = Chi2W'(value);
      TBL_Q_CHI2_LOOSE: c.q_chi2_loose = Chi2W'(value);
      TBL_Q_HITS: c.q_hits = 3'(value);
      TBL_WEIGHT: c.weight[o] = WeightW'(value);
      TBL_CUTS: begin
        unique case (i)
          0: c.pair_dphi[o] = WindowW'(value);
          1: c.pair_dz[o] = WindowW'(value);
          2: c.gap_base[o] = GapBaseW'(value);
          3: c.rinv_max[o] = CutW'(value);
          default: c.z0_max[o] = CutW'(value);
        endcase
      end
      TBL_GAP_RECIP: c.gap_recip[o][i] = RecipW'(value);
      TBL_WIN_PHI: c.win_phi[o][i] = WindowW'(value);
      TBL_WIN_Z: c.win_z[o][i] = WindowW'(value);
      TBL_MATCH_QUOTA: c.match_quota[o][i] = MatchQuotaW'(value);
      TBL_FIT_QUOTA: c.fit_quota[o][i] = FitQuotaW'(value);
      TBL_VAR_PHI: c.var_phi[o] = CovW'(value);
      TBL_VAR_Z: c.var_z[o] = CovW'(value);
      TBL_COV_INIT: c.cov_init[o][i] = CovW'(value);
      TBL_REGION_CAP: c.region_cap[o] = RegionCapW'(value);
      TBL_FIT_RECIP: c.fit_recip[o] = RecipW'(value);
      default: ;
    endcase
  endfunction

endpackage

module tb_const_bus
  import gct_pkg::*;
  import tb_const_pkg::*;
#(
    // the tables the unit holds after reset
    parameter const_bank_t Reset = gct_const_pkg::DefaultConsts
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  const_bank_t banks_i     [2],
    input  logic        win_start_i,
    input  logic        win_bank_i,
    output const_wr_t   const_wr_o,
    output logic        idle_o,
    output logic [1:0]  bank_idle_o
);

  // a unit can register the bus once more before its copies, so the bus counts as busy for two
  // cycles after a write
  localparam int Settle = 2;

  const_bank_t sent[2];
  const_wr_t   wr_q;
  int          settle_q[2];

  // every entry that differs from what was last sent goes out as one write, one a cycle
  function automatic const_wr_t next_write();
    const_wr_t wr;
    wr = '0;
    for (int b = 0; b < 2; b++) begin
      if (banks_i[b] == sent[b]) continue;
      for (int t = 0; t < NumTables; t++) begin
        shape_t sh;
        sh = shape(t);
        for (int o = 0; o < sh.rows; o++) begin
          for (int i = 0; i < sh.cols; i++) begin
            logic [ConstDataW-1:0] value;
            value = get(banks_i[b], sh.table_id, o, i);
            if (value != get(sent[b], sh.table_id, o, i)) begin
              wr.en = 1'b1;
              wr.bank = 1'(b);
              wr.table_id = sh.table_id;
              wr.outer = ConstOuterW'(o);
              wr.inner = ConstInnerW'(i);
              wr.data = value;
              return wr;
            end
          end
        end
      end
    end
    return wr;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent[0] = Reset;
      sent[1] = Reset;
      wr_q <= '0;
      settle_q <= '{0, 0};
    end else begin
      const_wr_t wr;

      // taken before this edge's write, so a write still due counts as not loaded
      if (win_start_i && !bank_idle_o[win_bank_i]) begin
        $display("FAIL tables not loaded at a window start, bank %0d", win_bank_i);
        $fatal(1);
      end

      wr = next_write();
      if (wr.en) begin
        put(sent[wr.bank], wr.table_id, int'(wr.outer), int'(wr.inner), wr.data);
      end
      wr_q <= wr;
      for (int b = 0; b < 2; b++) begin
        if (wr.en && wr.bank == 1'(b)) settle_q[b] <= Settle;
        else if (settle_q[b] > 0) settle_q[b] <= settle_q[b] - 1;
      end
    end
  end

  assign const_wr_o = wr_q;
  for (genvar b = 0; b < 2; b++) begin : g_idle
    assign bank_idle_o[b] = !(wr_q.en && wr_q.bank == 1'(b)) && settle_q[b] == 0
                            && banks_i[b] == sent[b];
  end

  assign idle_o = &bank_idle_o;

endmodule

module tb_const_copy
  import gct_pkg::*;
  import tb_const_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  const_wr_t   const_wr_i,
    output const_bank_t banks_o   [2]
);

  // the banks as the write bus has built them, the write on the bus already applied, which is
  // when a register copy in the control unit would have changed
  const_bank_t copy_q[2];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q[0] <= gct_const_pkg::DefaultConsts;
      copy_q[1] <= gct_const_pkg::DefaultConsts;
    end else if (const_wr_i.en) begin
      const_bank_t next;
      next = copy_q[const_wr_i.bank];
      put(next, const_wr_i.table_id, int'(const_wr_i.outer), int'(const_wr_i.inner),
          const_wr_i.data);
      copy_q[const_wr_i.bank] <= next;
    end
  end

  always_comb begin
    const_bank_t view[2];
    view[0] = copy_q[0];
    view[1] = copy_q[1];
    if (const_wr_i.en) begin
      put(view[const_wr_i.bank], const_wr_i.table_id, int'(const_wr_i.outer),
          int'(const_wr_i.inner), const_wr_i.data);
    end
    banks_o[0] = view[0];
    banks_o[1] = view[1];
  end

endmodule
