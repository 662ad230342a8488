module tb_kf;

  import gct_pkg::*;
  import gct_const_pkg::*;
  import tb_kf_model_pkg::*;
  import tb_kf_stim_pkg::*;

  localparam int Lanes = 2;
  localparam int Slots = ThreadsPerLane;
  localparam int NumEvents = 12;
  localparam int NumSets = 5;
  localparam int FirstWindow = 200;
  localparam int AdmitLead = 40;
  localparam int DupOffset = WinDup - WinFit;
  localparam int FormatOffset = DupOffset + SlotCycles + 6;
  localparam int WatchdogCycles = 20000;
  localparam int LoadSettle = 4;

  logic clk;
  logic rst_n;
  win_t win;
  const_bank_t cfg[2];
  const_wr_t const_wr;
  logic      const_idle;

  tb_const_bus u_const_bus (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .banks_i   (cfg),
      .win_start_i(win.start),
      .win_bank_i (win.desc.bank),
      .const_wr_o(const_wr),
      .idle_o    (const_idle),
      .bank_idle_o()
  );

  fit_wr_t fit_wr[Lanes];
  fit_rd_t ft_rd[2][Lanes];
  fitted_t ft_rd_data[2][Lanes];

  gct_kf #(
      .NumLanes(Lanes)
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
  int ev_slot[NumEvents] = '{0, 1, 2, 4, 5, 6, 9, 10, 11, 12, 14, 15};
  int ev_bank[NumEvents] = '{0, 1, 0, 0, 1, 0, 0, 1, 0, 1, 0, 1};
  int ev_set[NumEvents] = '{0, 1, 0, 0, 2, 0, 3, 4, 3, 4, 0, 1};
  stim_e ev_stim[NumEvents][Lanes] = '{
      '{STIM_REAL, STIM_MISS},
      '{STIM_MISS, STIM_REAL},
      '{STIM_SAT, STIM_SAT},
      '{STIM_MISS, STIM_RAND},
      '{STIM_EDGE, STIM_EDGE},
      '{STIM_RAND, STIM_SAT},
      '{STIM_SAT, STIM_RAND},
      '{STIM_RAND, STIM_SAT},
      '{STIM_REAL, STIM_MISS},
      '{STIM_EDGE, STIM_SAT},
      '{STIM_CIRCLE, STIM_CIRCLE},
      '{STIM_CIRCLE, STIM_CIRCLE}
  };

  const_bank_t sets[NumSets];
  cand_t cands[NumEvents][Lanes][Slots];
  fitted_t expected[NumEvents][Lanes][Slots];
  int window[NumEvents];
  logic reload[NumEvents];
  int load_at[NumEvents];

  // table writes that turn bank a into bank b, only the fit tables differ between the sets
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
  logic chk_valid[2][4];
  int chk_event[2][4];
  int chk_slot[2][4];

  initial begin
    int loaded[2];
    int shift;
    int load_end;
    sets[0] = make_cfg(CFG_DEFAULT);
    sets[1] = make_cfg(CFG_TUNED);
    sets[2] = make_cfg(CFG_EDGE);
    sets[3] = make_cfg(CFG_GARBAGE);
    sets[4] = make_cfg(CFG_GARBAGE);
    loaded  = '{0, 0};
    shift   = 0;
    load_end = 10;
    for (int e = 0; e < NumEvents; e++) begin
      ev_slot[e] += shift;
      window[e] = FirstWindow + SlotCycles * ev_slot[e];
      reload[e] = (loaded[ev_bank[e]] != ev_set[e]);

      // a reload goes out on the table write bus once the last event on the bank has been fitted,
      // and the event moves on by two slots at a time until the writes are done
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
          cands[e][l][s] = make_cand(ev_stim[e][l], sets[ev_set[e]], l, s);
          expected[e][l][s] = fit(cands[e][l][s], sets[ev_set[e]]);
        end
      end
    end

    // a bank is reloaded only when no earlier event still fits with it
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
    checked_valid = 0;
    checked_total = 0;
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

  // stimulus and checks, on the falling edge
  function automatic void show(string name, fitted_t ft);
    $display(
        "  %-8s valid %0d cid %0d/%0d/%0d par %0d %0d %0d %0d chi2 %0d layers %0d %0d %0d %0d %0d %0d hit %b",
        name, ft.valid, ft.cid.region, ft.cid.stype, ft.cid.index, int'(ft.par.rinv),
        int'(ft.par.phi0), int'(ft.par.tanl), int'(ft.par.z0), ft.chi2, ft.chi2_layer[0],
        ft.chi2_layer[1], ft.chi2_layer[2], ft.chi2_layer[3], ft.chi2_layer[4], ft.chi2_layer[5],
        ft.hit);
  endfunction

  task automatic compare(input int port, input int e, input int lane, input int slot);
    fitted_t got;
    fitted_t exp;
    got = ft_rd_data[port][lane];
    exp = expected[e][lane][slot];
    checked_total++;
    if (exp.valid) checked_valid++;
    if (got !== exp) begin
      $display("FAIL event %0d lane %0d slot %0d port %0d", e, lane, slot, port);
      show("expected", exp);
      show("got", got);
      $fatal(1);
    end
  endtask

  always @(negedge clk) begin
    win <= '0;
    for (int l = 0; l < Lanes; l++) begin
      fit_wr[l]   <= '0;
      ft_rd[0][l] <= '0;
      ft_rd[1][l] <= '0;
    end

    // read data of requests two cycles back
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
      $display("checked %0d slots, %0d with a track", checked_total, checked_valid);
      $display("updates %0d, det zero %0d, det negative %0d, index 0 %0d, index 255 %0d",
               seen_updates, seen_det_zero, seen_det_negative, seen_index_low, seen_index_high);
      $display("bitlen 1 %0d, bitlen 46+ %0d, gain sat %0d, chi2 sat %0d, par sat %0d, cov sat %0d",
               seen_bitlen_one, seen_bitlen_max, seen_gain_sat, seen_chi2_sat, seen_par_sat,
               seen_cov_sat);
      $display("turning angle at the cut %0d, prediction sat %0d", seen_arc_cut, seen_pred_sat);
      if (seen_det_zero == 0 || seen_det_negative == 0 || seen_index_low == 0
          || seen_index_high == 0 || seen_bitlen_one == 0 || seen_bitlen_max == 0
          || seen_gain_sat == 0 || seen_chi2_sat == 0 || seen_par_sat == 0
          || seen_arc_cut == 0 || seen_pred_sat == 0) begin
        $display("FAIL corner cases not reached");
        $fatal(1);
      end
      $display("PASS kf");
      $finish;
    end
  end

endmodule
