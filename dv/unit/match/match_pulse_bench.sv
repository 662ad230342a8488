module match_pulse_bench
  import gct_pkg::*;
  import gct_const_pkg::*;
  import match_ref_pkg::*;
#(
    parameter int unsigned NumMatchEngines = 16,
    parameter int unsigned TrialsPerEngine = 6,
    parameter int unsigned Seed = 1
);

  localparam int unsigned NumRegions = 8;
  localparam int unsigned NumTypes = 2;
  localparam int unsigned NumMems = NumRegions * MemsPerRegion;
  localparam int unsigned Positions = NumTypes * SeedsPerEngine;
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
  logic clear;
  logic clear_page;
  cand_rd_t cb_rd[NumRegions];
  cand_t cb_rd_data[NumRegions];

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

  logic [CandPages-1:0][Positions-1:0] valid_bits[NumRegions];

  gct_cand_buf #(
      .NumRegions(NumRegions),
      .NumTypes  (NumTypes)
  ) u_cand_buf (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .clear_page_i(clear_page),
      .wr_valid_i  (wr_valid),
      .wr_region_i (wr_region),
      .wr_page_i   (wr_page),
      .wr_stype_i  (wr_stype),
      .wr_pass_i   (wr_pass),
      .wr_seeds_i  (wr_seeds),
      .wr_cand_i   (wr_cand),
      .rd_i        (cb_rd),
      .rd_data_o   (cb_rd_data)
  );

  assign valid_bits = u_cand_buf.valid_q;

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
  bit active_page;
  cand_t active_expect;
  logic [CandPages-1:0][Positions-1:0] valid_before[NumRegions];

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
                           || wr_page[p] != active_page || wr_seeds[p] != SeedsPerPass'(1)
                           || wr_cand[p][0] != active_expect)) begin
          $display("expected %s", cand_text(active_expect));
          $display("seen     %s", cand_text(wr_cand[p][0]));
          fail("pass result");
        end
      end
      if (active_engine >= 0) begin
        for (int r = 0; r < NumRegions; r++) begin
          for (int pg = 0; pg < CandPages; pg++) begin
            for (int pos = 0; pos < Positions; pos++) begin
              bit want;
              want = valid_before[r][pg][pos];
              if (r == active_region && pg == active_page
                  && pos == active_stype * SeedsPerEngine + active_pass * SeedsPerPass
                  && t > WriteLead) begin
                want = active_expect.valid;
              end
              if (valid_bits[r][pg][pos] != want) begin
                fail($sformatf(
                     "region %0d page %0d position %0d changed at grant + %0d", r, pg, pos, t));
              end
            end
          end
        end
      end
    end
  end

  // one trial: a grant of one seed to engine e
  int unsigned trials = 0;
  int unsigned writes = 0;

  task automatic trial(input int unsigned engine);
    int unsigned port;
    int unsigned region;
    int unsigned stype;
    int unsigned pass;
    int unsigned index;
    bit page;
    seed_t seed;
    cand_t want_cand;

    port = (NumMatchEngines > 1) ? engine % 2 : 0;
    region = $urandom_range(0, NumRegions - 1);
    stype = $urandom_range(0, NumTypes - 1);
    pass = $urandom_range(0, SeedsPerEngine / SeedsPerPass - 1);
    index = pass * SeedsPerPass;
    page = $urandom_range(0, 1);

    // constants and stored stubs, with stubs on the seed's projections
    cfg = DefaultConsts;
    cfg.min_layers = 3'($urandom_range(0, 4));
    seed.par.rinv = ParW'($urandom_range(0, 40000) - 20000);
    seed.par.phi0 = ParW'($urandom_range(0, 60000));
    seed.par.tanl = ParW'($urandom_range(0, 80000) - 40000);
    seed.par.z0 = ParW'($urandom_range(0, 16000) - 8000);
    seed.inner_addr = AddrW'($urandom_range(0, MemDepth - 1));
    seed.outer_addr = AddrW'($urandom_range(0, MemDepth - 1));
    for (int r = 0; r < NumRegions; r++) begin
      for (int m = 0; m < MemsPerRegion; m++) begin
        mems[r].count[m] = $urandom_range(0, MemDepth);
        for (int a = 0; a < MemDepth; a++) begin
          mems[r].entry[m][a] = stub_t'({$urandom, $urandom});
        end
      end
    end
    for (int l = 0; l < NumLayers; l++) begin
      if (SeedLayers[stype].proj[l] && $urandom_range(0, 3) != 0) begin
        longint phi_p;
        longint z_p;
        int unsigned m;
        stub_t x;
        phi_p = proj_phi(seed.par, 32'(cfg.radius[l]));
        z_p = proj_z(seed.par, 32'(cfg.radius[l]));
        m = 32'(mem_of_layer(LayerW'(l), z_p >= 0));
        x = stub_t'({$urandom, $urandom});
        x.phi = PhiStoredW'(phi_p >>> 2);
        x.z = ZW'(z_p >>> 3);
        mems[region].count[m] = MemDepth;
        mems[region].entry[m][$urandom_range(0, MemDepth-1)] = x;
      end
    end
    want_cand = expect_cand(region, stype, index, seed, cfg, mems[region], stats);

    // clear both pages
    @(negedge clk);
    clear = 1'b1;
    clear_page = 1'b0;
    @(negedge clk);
    clear_page = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    repeat (2) @(negedge clk);

    // grant
    active_engine = engine;
    active_grant = now;
    active_port = port;
    active_region = region;
    active_stype = stype;
    active_pass = pass;
    active_page = page;
    active_expect = want_cand;
    valid_before = valid_bits;
    grant[port].valid = 1'b1;
    grant[port].page = page;
    grant[port].region = RegionW'(region);
    grant[port].tidx = TypeW'(stype);
    grant[port].index = SeedIdxW'(index);
    grant_engine[port] = EngineW'(engine);
    grant_seeds[port] = SeedsPerPass'(1);
    @(negedge clk);
    grant[port] = '0;
    @(negedge clk);
    for (int k = 0; k < SeedsPerPass; k++) begin
      seed_data[port][k] = seed_t'({$urandom, $urandom, $urandom});
    end
    seed_data[port][0] = seed;
    @(negedge clk);
    for (int k = 0; k < SeedsPerPass; k++) begin
      seed_data[port][k] = seed_t'({$urandom, $urandom, $urandom});
    end

    repeat (TrialCycles - 3) @(negedge clk);

    // read the position back
    @(negedge clk);
    cb_rd[region].valid = 1'b1;
    cb_rd[region].page  = page;
    cb_rd[region].pos   = PosW'(stype * SeedsPerEngine + index);
    @(negedge clk);
    cb_rd[region] = '0;
    @(negedge clk);
    if (cb_rd_data[region] != (want_cand.valid ? want_cand : '0)) begin
      fail("read back");
    end
    writes += 32'(want_cand.valid);
    trials++;
    active_engine = -1;
  endtask

  initial begin
    repeat (TrialsPerEngine * NumMatchEngines * (TrialCycles + 12) + 200) @(posedge clk);
    $display("FAIL watchdog");
    $fatal(1);
  end

  initial begin
    void'($urandom(Seed));
    clear = 1'b0;
    clear_page = 1'b0;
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
      cb_rd[r] = '0;
      for (int m = 0; m < MemsPerRegion; m++) begin
        mems[r].count[m] = 0;
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int i = 0; i < TrialsPerEngine; i++) begin
      for (int e = 0; e < NumMatchEngines; e++) begin
        trial(e);
      end
    end
    $display("trials %0d, candidates written %0d", trials, writes);
    $display("PASS match pulse, %0d engines", NumMatchEngines);
    $finish;
  end

endmodule
