module tb_kf5;

  import gct_pkg::*;
  import gct_const_pkg::*;
  import tb_kf_stim_pkg::*;
  import tb_kf5_model_pkg::*;
  import tb_kf5_stim_pkg::*;

  localparam int Lanes = NumLanes;
  localparam int Slots = ThreadsPerLane;
  localparam int NumEvents = 16;
  localparam int NumSets = 5;
  localparam int FirstWindow = 200;
  localparam int AdmitLead = 40;
  localparam int DupOffset = WinDup - WinFit;
  localparam int FormatOffset = DupOffset + SlotCycles + 6;
  localparam int WatchdogCycles = 30000;
  localparam int LoadSettle = 4;
  localparam int D0LoadStart = 8;
  localparam int D0LoadEnd = D0LoadStart + 2 * NumSeedTypesMax + 4;

  logic clk;
  logic rst_n;
  win_t win;
  const_bank_t cfg[2];
  const_wr_t bus_wr;
  const_wr_t d0_wr;
  const_wr_t const_wr;
  logic const_idle;

  tb_const_bus u_const_bus (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .banks_i    (cfg),
      .win_start_i(win.start),
      .win_bank_i (win.desc.bank),
      .const_wr_o (bus_wr),
      .idle_o     (const_idle),
      .bank_idle_o()
  );

  // the d0 column of the start covariance is written by the bench, before the other tables
  assign const_wr = d0_wr.en ? d0_wr : bus_wr;

  fit5_wr_t fit_wr[Lanes];
  fit_rd_t ft_rd[2][Lanes];
  fitted5_t ft_rd_data[2][Lanes];

  gct_kf #(
      .NumLanes (Lanes),
      .NumPar   (NumParDisplaced),
      .fit_in_t (fit5_wr_t),
      .fit_out_t(fitted5_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .win_fit_i   (win),
      .const_wr_i  (const_wr),
      .fit_wr_i    (fit_wr),
      .ft_rd_i     (ft_rd),
      .ft_rd_data_o(ft_rd_data)
  );

  // event plan
  int ev_slot[NumEvents] = '{0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 11, 12, 14, 15, 16, 17};
  int ev_bank[NumEvents] = '{0, 1, 0, 1, 0, 1, 0, 0, 1, 0, 1, 0, 0, 1, 0, 1};
  int ev_set[NumEvents] = '{0, 0, 0, 0, 1, 1, 0, 2, 1, 2, 1, 3, 3, 4, 0, 4};
  // stimulus kinds of lanes 0 and 1, which the other lanes take from later events
  stim5_e ev_stim[NumEvents][2] = '{
      '{STIM5_PROMPT, STIM5_DISPLACED},
      '{STIM5_TRIPLET, STIM5_PROMPT},
      '{STIM5_DISPLACED, STIM5_R_ZERO},
      '{STIM5_R_ZERO, STIM5_TRIPLET},
      '{STIM5_SAT, STIM5_MISS},
      '{STIM5_TRIPLET, STIM5_SAT},
      '{STIM5_DISPLACED, STIM5_TRIPLET},
      '{STIM5_EDGE, STIM5_EDGE},
      '{STIM5_SAT, STIM5_RAND},
      '{STIM5_EDGE, STIM5_SAT},
      '{STIM5_DISPLACED, STIM5_PROMPT},
      '{STIM5_RAND, STIM5_SAT},
      '{STIM5_SAT, STIM5_RAND},
      '{STIM5_RAND, STIM5_R_ZERO},
      '{STIM5_TRIPLET, STIM5_DISPLACED},
      '{STIM5_RAND, STIM5_SAT}
  };

  const_bank_t sets[NumSets];
  cov_d0_t cov_d0[2];
  cand5_t cands[NumEvents][Lanes][Slots];
  fit5_trace_t expected[NumEvents][Lanes][Slots];
  int window[NumEvents];
  logic reload[NumEvents];
  int load_at[NumEvents];
  int page_event[4];

  function automatic int count_writes(const_bank_t a, const_bank_t b);
    int writes;
    writes = 0;
    for (int l = 0; l < NumLayers; l++) begin
      writes += int'(a.var_phi[l] != b.var_phi[l]) + int'(a.var_z[l] != b.var_z[l]);
    end
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      for (int k = 0; k < NumCovInit; k++) writes += int'(a.cov_init[s][k] != b.cov_init[s][k]);
    end
    for (int i = 0; i < FitRecipEntries; i++) writes += int'(a.fit_recip[i] != b.fit_recip[i]);
    return writes;
  endfunction

  int checked_valid;
  int checked_total;
  int checked_passes;
  int prompt_checked;
  int prompt_phi_off;
  logic chk_valid[2][4];
  int chk_event[2][4];
  int chk_slot[2][4];

  // with d0 = 0 the z prediction is that of the prompt build, and phi differs only in rounding
  task automatic check_prompt_prediction(cand5_t cand, const_bank_t c);
    tb_kf_model_pkg::fit_state_t st4;
    fit5_state_t st5;
    longint e1_4, e2_4;
    num_t e1_5, e2_5, g;
    longint rinv_cut, arc_cut;
    if (!cand.valid || cand.par.d0 != '0) return;

    // turning angle at the pt cut in L6
    rinv_cut = 0;
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      if (longint'(DisplacedConsts.rinv_max[s]) > rinv_cut)
        rinv_cut = longint'(DisplacedConsts.rinv_max[s]);
    end
    arc_cut = (rinv_cut * longint'(DisplacedConsts.radius[NumLayers-1]) + (longint'(1) <<< 11)) >>> 12;

    for (int l = 0; l < NumLayers; l++) begin
      longint r, m1, m2, arc;
      if (!cand.hit[l]) continue;
      st4.x = '{
          longint'(cand.par.rinv),
          longint'(cand.par.phi0),
          longint'(cand.par.tanl),
          longint'(cand.par.z0)
      };
      st5.x = '{
          num_t'(cand.par.rinv),
          num_t'(cand.par.phi0),
          num_t'(cand.par.tanl),
          num_t'(cand.par.z0),
          0
      };
      tb_kf_model_pkg::measurement(cand.stub[l], r, m1, m2);
      tb_kf_model_pkg::residual(st4, r, m1, m2, e1_4, e2_4);
      g = slope(num_t'(r), c);
      residual(st5, num_t'(r), g, num_t'(m1), num_t'(m2), e1_5, e2_5);
      prompt_checked++;
      if (e2_5 != num_t'(e2_4)) begin
        $display("FAIL d0 = 0 z residual %0d, prompt build %0d, stub %0d", e2_5, e2_4, l);
        $fatal(1);
      end

      // phi is bounded only up to the turning angle at the pt cut, so it is not compared beyond it
      arc = (longint'(cand.par.rinv) * r + (longint'(1) <<< 11)) >>> 12;
      if (arc > arc_cut || -arc > arc_cut) continue;

      if (e1_5 != num_t'(e1_4)) prompt_phi_off++;
      if (e1_5 - num_t'(e1_4) > 1 || num_t'(e1_4) - e1_5 > 1) begin
        $display("FAIL d0 = 0 phi residual %0d, prompt build %0d, stub %0d", e1_5, e1_4, l);
        $fatal(1);
      end
    end
  endtask

  initial begin
    int loaded[2];
    int shift;
    int load_end;
    sets[0] = make_cfg(CFG_DEFAULT);
    sets[1] = make_cfg(CFG_TUNED);
    sets[2] = make_cfg(CFG_EDGE);
    sets[3] = make_cfg(CFG_GARBAGE);
    sets[4] = make_cfg(CFG_GARBAGE);
    cov_d0[0] = make_cov_d0(0);
    cov_d0[1] = make_cov_d0(1);
    loaded = '{0, 0};
    shift = 0;
    load_end = D0LoadEnd;
    prompt_checked = 0;
    prompt_phi_off = 0;
    for (int e = 0; e < NumEvents; e++) begin
      ev_slot[e] += shift;
      window[e]  = FirstWindow + SlotCycles * ev_slot[e];
      reload[e]  = (loaded[ev_bank[e]] != ev_set[e]);
      load_at[e] = -1;
      if (reload[e]) begin
        int ready;
        load_at[e] = load_end;
        for (int o = 0; o < e; o++) begin
          if (ev_bank[o] == ev_bank[e] && window[o] + DupOffset + 1 > load_at[e]) begin
            load_at[e] = window[o] + DupOffset + 1;
          end
        end
        ready = load_at[e] + count_writes(sets[loaded[ev_bank[e]]], sets[ev_set[e]]) + LoadSettle;
        while (window[e] < ready) begin
          ev_slot[e] += 2;
          shift += 2;
          window[e] = FirstWindow + SlotCycles * ev_slot[e];
        end
        load_end = ready;
      end
      loaded[ev_bank[e]] = ev_set[e];
      for (int l = 0; l < Lanes; l++) begin
        for (int s = 0; s < Slots; s++) begin
          cands[e][l][s] = make_cand5(ev_stim[(e+l/2)%NumEvents][l%2], sets[ev_set[e]], l, s);
          expected[e][l][s] = fit(cands[e][l][s], sets[ev_set[e]], cov_d0[ev_bank[e]]);
          check_prompt_prediction(cands[e][l][s], sets[ev_set[e]]);
        end
      end
    end

    for (int e = 0; e < NumEvents; e++) begin
      for (int o = 0; o < e; o++) begin
        if (reload[e] && ev_bank[o] == ev_bank[e] && window[o] + DupOffset >= window[e]) begin
          $display("FAIL plan reloads bank %0d under event %0d", ev_bank[e], o);
          $fatal(1);
        end
      end
    end

    cfg[0] = sets[0];
    cfg[1] = sets[0];
    win = '0;
    d0_wr = '0;
    checked_valid = 0;
    checked_total = 0;
    checked_passes = 0;
    page_event = '{-1, -1, -1, -1};
    for (int l = 0; l < Lanes; l++) begin
      fit_wr[l]   = '0;
      ft_rd[0][l] = '0;
      ft_rd[1][l] = '0;
    end
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 4; k++) chk_valid[p][k] = 1'b0;
    end
  end

  // clock, reset and watchdog
  int cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic void show(string name, fitted5_t ft);
    $display(
        "  %-8s valid %0d cid %0d/%0d/%0d par %0d %0d %0d %0d %0d chi2 %0d layers %0d %0d %0d %0d %0d %0d hit %b",
        name, ft.valid, ft.cid.region, ft.cid.stype, ft.cid.index, int'(ft.par.rinv),
        int'(ft.par.phi0), int'(ft.par.tanl), int'(ft.par.z0), int'(ft.par.d0), ft.chi2,
        ft.chi2_layer[0], ft.chi2_layer[1], ft.chi2_layer[2], ft.chi2_layer[3], ft.chi2_layer[4],
        ft.chi2_layer[5], ft.hit);
  endfunction

  task automatic compare(input int port, input int e, input int lane, input int slot);
    fitted5_t got;
    fitted5_t exp;
    got = ft_rd_data[port][lane];
    exp = expected[e][lane][slot].track;
    checked_total++;
    if (exp.valid) checked_valid++;
    if (got !== exp) begin
      $display("FAIL event %0d lane %0d slot %0d port %0d", e, lane, slot, port);
      show("expected", exp);
      show("got", got);
      $fatal(1);
    end
  endtask

  // every state entry, covariance entry and layer chi-square after every pass of a live thread
  gct_kf_pkg::kf_ctl_t  tap_ctl[Lanes];
  gct_kf_pkg::kf5_ctx_t tap_ctx[Lanes];

  for (genvar i = 0; i < Lanes; i++) begin : g_tap
    assign tap_ctl[i] = u_dut.g_lane[i].u_lane.ring_ctl;
    assign tap_ctx[i] = u_dut.g_lane[i].u_lane.ring_ctx;
  end

  task automatic compare_pass(input int lane);
    gct_kf_pkg::kf_ctl_t ctl;
    gct_kf_pkg::kf5_ctx_t got;
    fit5_state_t exp;
    int e;
    ctl = tap_ctl[lane];
    got = tap_ctx[lane];
    if (!(ctl.valid && ctl.live)) return;
    e   = page_event[ctl.page];
    exp = expected[e][lane][ctl.slot].after[ctl.pass];
    checked_passes++;
    if ($test$plusargs("trace")) begin
      $display("pass e%0d l%0d s%0d p%0d got x %0d %0d %0d %0d %0d exp %0d %0d %0d %0d %0d", e,
               lane, ctl.slot, ctl.pass, int'($signed(got.x[0])), int'($signed(got.x[1])),
               int'($signed(got.x[2])), int'($signed(got.x[3])), int'($signed(got.x[4])), exp.x[0],
               exp.x[1], exp.x[2], exp.x[3], exp.x[4]);
    end
    for (int i = 0; i < 5; i++) begin
      if (num_t'($signed(got.x[i])) != exp.x[i]) begin
        $display("FAIL event %0d lane %0d slot %0d pass %0d x[%0d] %0d, expected %0d", e, lane,
                 ctl.slot, ctl.pass, i, int'($signed(got.x[i])), exp.x[i]);
        $fatal(1);
      end
      for (int j = i; j < 5; j++) begin
        if (num_t'($signed(got.cov[gct_kf_pkg::cov_index_of(i, j, 5)])) != exp.p[i][j]) begin
          $display("FAIL event %0d lane %0d slot %0d pass %0d P[%0d][%0d] %0d, expected %0d", e,
                   lane, ctl.slot, ctl.pass, i, j, $signed(got.cov[gct_kf_pkg::cov_index_of(i, j, 5
                                                               )]), exp.p[i][j]);
          $fatal(1);
        end
      end
    end
    for (int l = 0; l < NumLayers; l++) begin
      if (num_t'(got.chi2_layer[l]) != exp.chi2_layer[l]) begin
        $display("FAIL event %0d lane %0d slot %0d pass %0d chi2_layer[%0d] %0d, expected %0d", e,
                 lane, ctl.slot, ctl.pass, l, got.chi2_layer[l], exp.chi2_layer[l]);
        $fatal(1);
      end
    end
  endtask

  always @(negedge clk) begin
    win   <= '0;
    d0_wr <= '0;
    for (int l = 0; l < Lanes; l++) begin
      fit_wr[l]   <= '0;
      ft_rd[0][l] <= '0;
      ft_rd[1][l] <= '0;
    end

    // d0 column of both banks, while the bus is idle
    if (cycle >= D0LoadStart && cycle < D0LoadStart + 2 * NumSeedTypesMax) begin
      int k;
      k = cycle - D0LoadStart;
      d0_wr <= '{
          en: 1'b1,
          bank: 1'(k / NumSeedTypesMax),
          table_id: TBL_COV_INIT,
          outer: ConstOuterW'(k % NumSeedTypesMax),
          inner: ConstInnerW'(gct_kf_pkg::ParD0),
          data: ConstDataW'(cov_d0[k/NumSeedTypesMax][k%NumSeedTypesMax])
      };
      if (bus_wr.en) begin
        $display("FAIL table bus busy while the d0 column is written");
        $fatal(1);
      end
    end

    for (int l = 0; l < Lanes; l++) compare_pass(l);

    for (int p = 0; p < 2; p++) begin
      if (chk_valid[p][cycle%4]) begin
        for (int l = 0; l < Lanes; l++) compare(p, chk_event[p][cycle%4], l, chk_slot[p][cycle%4]);
        chk_valid[p][cycle%4] = 1'b0;
      end
    end

    for (int e = 0; e < NumEvents; e++) begin
      int w;
      int s;
      w = window[e];

      if (reload[e] && cycle == load_at[e]) cfg[ev_bank[e]] <= sets[ev_set[e]];

      if (cycle >= w - AdmitLead && cycle < w - AdmitLead + Slots) begin
        s = cycle - (w - AdmitLead);
        for (int l = 0; l < Lanes; l++) begin
          fit_wr[l] <= '{
              en: 1'b1,
              page: 2'(ev_slot[e]),
              slot: ThreadW'(s),
              cand: cands[e][l][s]
          };
        end
      end

      if (cycle == w) begin
        page_event[ev_slot[e]%4] = e;
        win.start <= 1'b1;
        win.desc <= '{
            valid: 1'b1,
            number: EvtW'(ev_slot[e]),
            tag: TagW'(e),
            bank: 1'(ev_bank[e]),
            spy: 1'b0,
            link_err: '0
        };
      end

      for (int p = 0; p < 2; p++) begin
        int offset;
        offset = (p == 0) ? DupOffset : FormatOffset;
        if (cycle >= w + offset && cycle < w + offset + Slots) begin
          s = cycle - (w + offset);
          for (int l = 0; l < Lanes; l++) begin
            ft_rd[p][l] <= '{valid: 1'b1, page: 2'(ev_slot[e]), slot: ThreadW'(s)};
          end
          chk_valid[p][(cycle+ReadLatency)%4] = 1'b1;
          chk_event[p][(cycle+ReadLatency)%4] = e;
          chk_slot[p][(cycle+ReadLatency)%4]  = s;
        end
      end
    end

    if (cycle == window[NumEvents-1] + FormatOffset + Slots + ReadLatency + 2) begin
      bit missing;
      $display("checked %0d slots, %0d with a track, %0d passes", checked_total, checked_valid,
               checked_passes);
      $display("d0 = 0 residuals against the prompt build %0d, phi off by one %0d", prompt_checked,
               prompt_phi_off);
      missing = 1'b0;
      for (int k = 0; k < NUM_SEEN; k++) begin
        seen_e what;
        what = seen_e'(k);
        $display("  %-20s %0d", what.name(), seen[k]);
        // the newton step keeps y1 below 2^17, so neither its limit nor that of g in step 7 is
        // reached
        if (seen[k] == 0 && what != SEEN_RECIP_MAX && what != SEEN_NORM_SAT) missing = 1'b1;
      end
      if (missing || prompt_checked == 0) begin
        $display("FAIL corner cases not reached");
        $fatal(1);
      end
      $display("PASS kf5");
      $finish;
    end
  end

endmodule
