module match_pulse_bench
  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;
  import match_ref_pkg::*;
#(
    parameter int unsigned NumMatchEngines = 16,
    parameter int unsigned NumTypes = NumSeedTypes,
    parameter int unsigned TrialsPerEngine = 8,
    parameter int unsigned Seed = 1
);

  localparam int unsigned NumRegions = 8;
  localparam int unsigned NumMems = NumRegions * MemsPerRegion;
  localparam int unsigned EngineW = (NumMatchEngines > 1) ? $clog2(NumMatchEngines) : 1;
  localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass);

  // cycles after the grant
  localparam int unsigned LoadLead = 4;
  localparam int unsigned BusyFirst = 5;
  localparam int unsigned BusyLast = 14;
  localparam int unsigned WriteLead = 15;
  localparam int unsigned TrialCycles = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  seed_rd_t grant[GrantsPerCycle];
  logic [EngineW-1:0] grant_engine[GrantsPerCycle];
  logic [SeedsPerPass-1:0] grant_seeds[GrantsPerCycle];
  seed_t seed_data[GrantsPerCycle][SeedsPerPass];
  mem_stream_t stream[NumMems];
  const_bank_t cfg;
  logic [NumLayers-1:0][RadiusW-1:0] radius;
  logic [NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_phi;
  logic [NumTypes-1:0][NumLayers-1:0][WindowW-1:0] win_z;
  logic wr_valid[GrantsPerCycle];
  logic wr_page[GrantsPerCycle];
  logic [RegionW-1:0] wr_region[GrantsPerCycle];
  logic [TypeW-1:0] wr_stype[GrantsPerCycle];
  logic [PassW-1:0] wr_pass[GrantsPerCycle];
  logic [SeedsPerPass-1:0] wr_seeds[GrantsPerCycle];
  cand_t [SeedsPerPass-1:0] wr_cand[GrantsPerCycle];

  assign radius = cfg.radius;
  for (genvar s = 0; s < NumTypes; s++) begin : g_window
    assign win_phi[s] = cfg.win_phi[s];
    assign win_z[s]   = cfg.win_z[s];
  end

  gct_match_array #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .NumMatchEngines(NumMatchEngines)
  ) u_array (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .grant_i       (grant),
      .grant_engine_i(grant_engine),
      .grant_seeds_i (grant_seeds),
      .seed_i        (seed_data),
      .stream_i      (stream),
      .radius_i      (radius),
      .win_phi_i     (win_phi),
      .win_z_i       (win_z),
      .min_layers_i  (cfg.min_layers),
      .wr_valid_o    (wr_valid),
      .wr_page_o     (wr_page),
      .wr_region_o   (wr_region),
      .wr_stype_o    (wr_stype),
      .wr_pass_o     (wr_pass),
      .wr_seeds_o    (wr_seeds),
      .wr_cand_o     (wr_cand)
  );

  // engine activity and loads, probed per instance
  logic [NumMatchEngines-1:0] busy;
  logic [NumMatchEngines-1:0] loaded;

  for (genvar e = 0; e < NumMatchEngines; e++) begin : g_probe
    assign busy[e] = u_array.g_engine[e].u_engine.x_active_q
                     || u_array.g_engine[e].u_engine.y_valid_q
                     || u_array.g_engine[e].u_engine.done_q;
    assign loaded[e] = u_array.g_engine[e].u_engine.load_i;
  end

  int unsigned now = 0;
  ref_stats_t  stats = '{default: 0};

  always @(posedge clk) begin
    now <= now + 1;
  end

  task automatic fail(input string what);
    $display("FAIL %s (cycle %0d)", what, now);
    $fatal(1);
  endtask

  // stored stubs, streamed without a break
  region_mems_t mems[NumRegions];

  always @(negedge clk) begin
    for (int m = 0; m < NumMems; m++) begin
      stream[m].valid = rst_n;
      stream[m].row   = RowW'(now % MemRows);
      stream[m].count = CountW'(mems[m/MemsPerRegion].count[m%MemsPerRegion]);
      for (int b = 0; b < MemBanks; b++) begin
        stream[m].entry[b] = mems[m/MemsPerRegion].entry[m%MemsPerRegion][(now%MemRows)*MemBanks+b];
      end
    end
  end

  // the grant under test, checked in every cycle of the run
  int active_engine = -1;
  int unsigned active_grant;
  int unsigned active_port;
  int unsigned active_region;
  int unsigned active_stype;
  int unsigned active_pass;
  int unsigned active_slot;
  bit active_page;
  cand_t active_expect;

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned t;
      t = now - active_grant;
      for (int e = 0; e < NumMatchEngines; e++) begin
        bit want_busy;
        bit want_load;
        want_busy = e == active_engine && t >= BusyFirst && t <= BusyLast;
        want_load = e == active_engine && t == LoadLead;
        if (busy[e] != want_busy || loaded[e] != want_load) begin
          fail($sformatf("engine %0d active at grant + %0d, granted engine %0d", e, t, active_engine
               ));
        end
      end
      for (int p = 0; p < GrantsPerCycle; p++) begin
        bit want_write;
        want_write = active_engine >= 0 && p == active_port && t == WriteLead;
        if (wr_valid[p] != want_write) begin
          fail($sformatf("write on port %0d at grant + %0d", p, t));
        end
        if (want_write && (wr_region[p] != RegionW'(active_region)
                           || wr_stype[p] != TypeW'(active_stype) || wr_pass[p] != PassW'(active_pass)
                           || wr_page[p] != active_page
                           || wr_seeds[p] != SeedsPerPass'(1) << active_slot)) begin
          fail($sformatf(
               "pass fields region %0d type %0d pass %0d page %0d seeds %b",
               wr_region[p],
               wr_stype[p],
               wr_pass[p],
               wr_page[p],
               wr_seeds[p]
               ));
        end
        if (want_write) begin
          for (int k = 0; k < SeedsPerPass; k++) begin
            if (k == active_slot && wr_cand[p][k] != active_expect) begin
              $display("expected %s", cand_text(active_expect));
              $display("seen     %s", cand_text(wr_cand[p][k]));
              fail($sformatf("candidate of engine %0d type %0d", active_engine, active_stype));
            end
            if (k != active_slot && wr_cand[p][k].valid) begin
              fail($sformatf("candidate at position %0d without a seed", k));
            end
          end
        end
      end
    end
  end

  // L1 and L2 projections by half, and projections on z = 0 and z = -1
  int unsigned half_hits[2][2] = '{default: 0};
  int unsigned zero_hits = 0;
  int unsigned below_zero_hits = 0;
  int unsigned type_trials[NumTypes] = '{default: 0};

  gct_model model;
  slot_out model_out;

  // one trial: a grant of one seed to engine e
  int unsigned trials = 0;
  int unsigned valid_cands = 0;

  task automatic trial(input int unsigned engine, input int unsigned stype);
    int unsigned port;
    int unsigned region;
    int unsigned pass;
    int unsigned slot;
    int unsigned index;
    int unsigned pinned;
    bit page;
    seed_t seed;
    cand_t want_cand;
    cand_t bench_cand;

    port = (NumMatchEngines > 1) ? engine % 2 : 0;
    region = $urandom_range(0, NumRegions - 1);
    pass = $urandom_range(0, SeedsPerEngine / SeedsPerPass - 1);
    slot = $urandom_range(0, SeedsPerPass - 1);
    index = pass * SeedsPerPass + slot;
    page = $urandom_range(0, 1);

    // constants and stored stubs
    cfg = DefaultConsts;
    cfg.min_layers = 3'($urandom_range(0, 4));
    seed.par.rinv = ParW'($urandom_range(0, 40000) - 20000);
    seed.par.phi0 = ParW'($urandom_range(0, 60000));
    seed.par.tanl = ParW'($urandom_range(0, 80000) - 40000);
    seed.par.z0 = ParW'($urandom_range(0, 16000) - 8000);
    for (int r = 0; r < NumRegions; r++) begin
      for (int m = 0; m < MemsPerRegion; m++) begin
        mems[r].count[m] = $urandom_range(0, MemDepth);
        for (int a = 0; a < MemDepth; a++) begin
          mems[r].entry[m][a] = stub_t'({$urandom, $urandom});
        end
      end
    end
    for (int outer = 0; outer < 2; outer++) begin
      int unsigned m;
      int unsigned address;
      m = seed_mem(stype, outer[0]);
      address = $urandom_range(0, MemDepth - 1);
      if (mems[region].count[m] <= address) begin
        mems[region].count[m] = address + 1;
      end
      if (outer == 0) begin
        seed.inner_addr = AddrW'(address);
      end else begin
        seed.outer_addr = AddrW'(address);
      end
    end

    // A projection into L1 or L2 lands on z = 0 or z = -1 in some trials, the edge of the two
    // halves.
    pinned = NumLayers;
    if ($urandom_range(0, 2) == 0) begin
      for (int l = 0; l < 2; l++) begin
        if (SeedLayers[stype].proj[l] && (pinned == NumLayers || $urandom_range(0, 1))) begin
          pinned = l;
        end
      end
    end
    if (pinned < NumLayers) begin
      longint target;
      target = $urandom_range(0, 1) ? 0 : -1;
      seed.par.z0 = ParW'(target - ((longint'(seed.par.tanl) * longint'(cfg.radius[pinned])) >>> 9));
    end

    // a stub on the projection in the half of its sign, and for L1 and L2 a decoy on the same
    // place in the other half
    for (int l = 0; l < NumLayers; l++) begin
      if (SeedLayers[stype].proj[l] && $urandom_range(0, 3) != 0) begin
        longint phi_p;
        longint z_p;
        stub_t  x;
        phi_p = proj_phi(seed.par, 32'(cfg.radius[l]));
        z_p = proj_z(seed.par, 32'(cfg.radius[l]));
        x = stub_t'({$urandom, $urandom});
        x.phi = PhiStoredW'(phi_p >>> 2);
        x.z = ZW'(z_p >>> 3);
        for (int half = 0; half < 2; half++) begin
          int unsigned m;
          int unsigned address;
          m = 32'(mem_of_layer(LayerW'(l), half[0]));
          if (l >= 2 && half == 1) begin
            continue;
          end
          if (l < 2 && half != int'(z_p >= 0) && $urandom_range(0, 1)) begin
            continue;
          end
          address = $urandom_range(0, MemDepth - 1);
          mems[region].entry[m][address] = x;
          mems[region].entry[m][address].origin = origin_t'($urandom);
          if (mems[region].count[m] <= address) begin
            mems[region].count[m] = address + 1;
          end
        end
      end
    end

    model_region(model, model_out, cfg, region, mems[region]);
    want_cand  = model_cand(model, model_out, region, stype, index, seed);
    bench_cand = expect_cand(region, stype, index, seed, cfg, mems[region], stats);
    if (want_cand != bench_cand) begin
      $display("model %s", cand_text(want_cand));
      $display("bench %s", cand_text(bench_cand));
      fail("the model and the bench reference differ");
    end
    for (int l = 0; l < 2; l++) begin
      if (SeedLayers[stype].proj[l] && want_cand.hit[l]) begin
        longint z_p;
        z_p = proj_z(seed.par, 32'(cfg.radius[l]));
        half_hits[l][z_p>=0]++;
        zero_hits += 32'(z_p == 0);
        below_zero_hits += 32'(z_p == -1);
      end
    end

    // grant
    @(negedge clk);
    active_engine = engine;
    active_grant = now;
    active_port = port;
    active_region = region;
    active_stype = stype;
    active_pass = pass;
    active_slot = slot;
    active_page = page;
    active_expect = want_cand;
    grant[port].valid = 1'b1;
    grant[port].page = page;
    grant[port].region = RegionW'(region);
    grant[port].tidx = TypeW'(stype);
    grant[port].index = SeedIdxW'(pass * SeedsPerPass);
    grant_engine[port] = EngineW'(engine);
    grant_seeds[port] = SeedsPerPass'(1) << slot;
    @(negedge clk);
    grant[port] = '0;
    @(negedge clk);
    for (int k = 0; k < SeedsPerPass; k++) begin
      seed_data[port][k] = seed_t'({$urandom, $urandom, $urandom});
    end
    seed_data[port][slot] = seed;
    @(negedge clk);
    for (int k = 0; k < SeedsPerPass; k++) begin
      seed_data[port][k] = seed_t'({$urandom, $urandom, $urandom});
    end

    repeat (TrialCycles - 3) @(negedge clk);
    valid_cands += 32'(want_cand.valid);
    type_trials[stype]++;
    trials++;
    active_engine = -1;
  endtask

  initial begin
    repeat (TrialsPerEngine * NumMatchEngines * (TrialCycles + 2) + 200) @(posedge clk);
    $display("FAIL watchdog");
    $fatal(1);
  end

  // the run seed of the make target draws a stimulus of its own
  int unsigned run_seed = 0;

  initial begin
    void'($value$plusargs("SEED=%d", run_seed));
    void'($urandom(Seed + 1000 * run_seed));
    model = new();
    model_out = new();
    cfg = DefaultConsts;
    for (int p = 0; p < GrantsPerCycle; p++) begin
      grant[p] = '0;
      grant_engine[p] = '0;
      grant_seeds[p] = '0;
      for (int k = 0; k < SeedsPerPass; k++) begin
        seed_data[p][k] = '0;
      end
    end
    for (int r = 0; r < NumRegions; r++) begin
      for (int m = 0; m < MemsPerRegion; m++) begin
        mems[r].count[m] = 0;
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // every engine takes every seed type in turn
    for (int i = 0; i < TrialsPerEngine; i++) begin
      for (int e = 0; e < NumMatchEngines; e++) begin
        trial(e, (i + e) % NumTypes);
      end
    end
    $display("trials %0d, valid candidates %0d", trials, valid_cands);
    $display("L1 hits minus %0d plus %0d, L2 hits minus %0d plus %0d, on z = 0 %0d, on z = -1 %0d",
             half_hits[0][0], half_hits[0][1], half_hits[1][0], half_hits[1][1], zero_hits,
             below_zero_hits);
    if (TrialsPerEngine >= NumTypes) begin
      for (int s = 0; s < NumTypes; s++) begin
        if (type_trials[s] < NumMatchEngines) begin
          fail($sformatf("type %0d granted in %0d trials", s, type_trials[s]));
        end
      end
    end
    if (NumTypes > 4 && (half_hits[0][0] == 0 || half_hits[0][1] == 0 || half_hits[1][0] == 0
        || half_hits[1][1] == 0 || zero_hits == 0 || below_zero_hits == 0)) begin
      fail("a half of L1 or L2 was not reached");
    end
    $display("PASS match pulse, %0d engines, %0d types", NumMatchEngines, NumTypes);
    $finish;
  end

endmodule
