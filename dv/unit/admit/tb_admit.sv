module tb_admit;
  import gct_pkg::*;
  import gct_const_pkg::*;

  localparam int unsigned Regions = 8;
  localparam int unsigned Types = NumSeedTypes;
  localparam int unsigned NumPos = Types * SeedsPerEngine;
  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned NumEvents = 24;
  localparam int unsigned FirstStart = 20;
  localparam int unsigned ReadDeadline = 48;
  localparam int unsigned WriteDeadline = 80;
  localparam int unsigned Watchdog = FirstStart + SlotCycles * (NumEvents + 4);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  win_t                     win;
  const_bank_t              cfg       [      2];
  cand_rd_t                 cb_rd     [Regions];
  cand_t                    cb_rd_data[Regions];
  fit_wr_t                  fit_wr    [Regions];
  logic                     rpt_valid;
  logic        [  EvtW-1:0] rpt_event;
  logic        [CountW-1:0] rpt_guest [Regions];
  logic        [CountW-1:0] rpt_merge [Regions];
  logic        [SeedIdxW:0] rpt_trunc [Regions] [Types];

  gct_admit #(
      .NumRegions(Regions),
      .NumTypes  (Types)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .win_admit_i    (win),
      .cfg_i          (cfg),
      .cb_rd_o        (cb_rd),
      .cb_rd_data_i   (cb_rd_data),
      .fit_wr_o       (fit_wr),
      .rpt_valid_o    (rpt_valid),
      .rpt_event_o    (rpt_event),
      .rpt_guest_o    (rpt_guest),
      .rpt_merge_o    (rpt_merge),
      .rpt_fit_trunc_o(rpt_trunc)
  );

  // stimulus store
  cand_t ev_cand [NumEvents][Regions][NumPos];
  logic  ev_bank [NumEvents];

  // expected results
  cand_t exp_slot  [NumEvents][Regions][NumSlots];
  int    exp_guest [NumEvents][Regions];
  int    exp_merge [NumEvents][Regions];
  int    exp_trunc [NumEvents][Regions][Types];

  int errors = 0;

  // loop bounds held in variables, so the simulator build does not unroll the model
  int n_regions = Regions;
  int n_types = Types;
  int n_pos = NumPos;
  int n_slots = NumSlots;
  int n_events = NumEvents;
  int n_layers = NumLayers;
  int n_latency = ReadLatency;

  task automatic fail(input string what);
    $display("FAIL %s", what);
    errors++;
    $fatal(1, "FAIL %s", what);
  endtask

  // candidate building
  function automatic stub_t make_stub(input int link, input int cycle, input bit primary);
    stub_t stub;
    stub = '0;
    stub.phi = 16'($urandom_range(0, 65535));
    stub.z = 15'($urandom_range(0, 32767));
    stub.r = 12'($urandom_range(0, 4095));
    stub.bend = 5'($urandom_range(0, 31));
    stub.origin.link = LinkW'(link);
    stub.origin.cycle = CycleW'(cycle);
    stub.primary = primary;
    return stub;
  endfunction

  function automatic cand_t make_cand(input int region, input int pos, input logic [5:0] hit,
                                      input int key, input bit inner_primary);
    cand_t cand;
    int    lowest;
    cand = '0;
    cand.valid = 1'b1;
    cand.cid.region = RegionW'(region);
    cand.cid.stype = TypeW'(pos / SeedsPerEngine);
    cand.cid.index = SeedIdxW'(pos % SeedsPerEngine);
    cand.par.rinv = 18'($urandom());
    cand.par.phi0 = 18'($urandom());
    cand.par.tanl = 18'($urandom());
    cand.par.z0 = 18'($urandom());
    cand.hit = hit;
    lowest = -1;
    for (int l = n_layers - 1; l >= 0; l--) begin
      if (hit[l]) begin
        lowest = l;
      end
    end
    for (int l = 0; l < n_layers; l++) begin
      if (hit[l]) begin
        cand.stub[l] = make_stub(
            (key + 3 * l) % 24,
            (key * 7 + l) % 72,
            (l == lowest) ? inner_primary : bit'($urandom_range(
                0, 1))
        );
      end
    end
    return cand;
  endfunction

  // closed-form admission of one region
  function automatic bit same_stubs(input cand_t a, input cand_t b);
    if (a.hit != b.hit) begin
      return 1'b0;
    end
    for (int l = 0; l < n_layers; l++) begin
      if (a.hit[l] && a.stub[l].origin != b.stub[l].origin) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic expect_event(input int e);
    for (int r = 0; r < n_regions; r++) begin
      cand_t admitted[    $];
      int    taken   [Types];
      int    base    [Types];
      int    sum;
      sum = 0;
      for (int s = 0; s < n_types; s++) begin
        base[s] = sum;
        sum += int'(cfg[ev_bank[e]].fit_quota[r][s]);
        taken[s] = 0;
        exp_trunc[e][r][s] = 0;
      end
      exp_guest[e][r] = 0;
      exp_merge[e][r] = 0;
      for (int k = 0; k < n_slots; k++) begin
        exp_slot[e][r][k] = '0;
      end
      for (int p = 0; p < n_pos; p++) begin
        cand_t c;
        int    s;
        int    lowest;
        bit    merged;
        c = ev_cand[e][r][p];
        s = p / SeedsPerEngine;
        if (!c.valid) begin
          continue;
        end
        lowest = -1;
        for (int l = n_layers - 1; l >= 0; l--) begin
          if (c.hit[l]) begin
            lowest = l;
          end
        end
        merged = 1'b0;
        foreach (admitted[i]) begin
          if (same_stubs(admitted[i], c)) begin
            merged = 1'b1;
          end
        end
        if (lowest >= 0 && !c.stub[lowest].primary) begin
          exp_guest[e][r]++;
        end else if (merged) begin
          exp_merge[e][r]++;
        end else if (taken[s] < int'(cfg[ev_bank[e]].fit_quota[r][s])
                     && base[s] + taken[s] < NumSlots) begin
          exp_slot[e][r][base[s]+taken[s]] = c;
          taken[s]++;
          admitted.push_back(c);
        end else begin
          exp_trunc[e][r][s]++;
        end
      end
    end
  endtask

  // event set
  task automatic build_events();
    for (int e = 0; e < n_events; e++) begin
      ev_bank[e] = e[0];
      for (int r = 0; r < n_regions; r++) begin
        for (int p = 0; p < n_pos; p++) begin
          ev_cand[e][r][p] = '0;
        end
      end
    end

    // event 0 is empty

    // event 1: guests
    for (int r = 0; r < n_regions; r++) begin
      ev_cand[1][r][0] = make_cand(r, 0, 6'b000011, 100 + r, 1'b0);
      ev_cand[1][r][1] = make_cand(r, 1, 6'b000011, 200 + r, 1'b1);
      ev_cand[1][r][2] = make_cand(r, 2, 6'b111100, 300 + r, 1'b0);
      ev_cand[1][r][3] = make_cand(r, 3, 6'b110100, 400 + r, 1'b1);
      ev_cand[1][r][3].stub[5].primary = 1'b0;
      ev_cand[1][r][3].stub[4].primary = 1'b0;
      ev_cand[1][r][16] = make_cand(r, 16, 6'b001110, 500 + r, 1'b0);
      ev_cand[1][r][17] = make_cand(r, 17, 6'b100001, 600 + r, 1'b1);
    end

    // event 2: merges against admitted and non-admitted candidates
    for (int r = 0; r < n_regions; r++) begin
      ev_cand[2][r][0] = make_cand(r, 0, 6'b001111, 10, 1'b1);
      ev_cand[2][r][1] = ev_cand[2][r][0];
      ev_cand[2][r][1].cid.index = 1;
      ev_cand[2][r][1].par.rinv = 18'd77;
      ev_cand[2][r][2] = make_cand(r, 2, 6'b001111, 20, 1'b0);
      ev_cand[2][r][3] = ev_cand[2][r][2];
      ev_cand[2][r][3].cid.index = 3;
      ev_cand[2][r][3].stub[0].primary = 1'b1;
      ev_cand[2][r][4] = make_cand(r, 4, 6'b001110, 10, 1'b1);
      ev_cand[2][r][5] = ev_cand[2][r][0];
      ev_cand[2][r][5].cid.index = 5;
      ev_cand[2][r][5].stub[4].origin = 12'hABC;
      ev_cand[2][r][6] = ev_cand[2][r][3];
      ev_cand[2][r][6].cid.index = 6;
      ev_cand[2][r][7] = make_cand(r, 7, 6'b110011, 30, 1'b1);
      ev_cand[2][r][9] = ev_cand[2][r][7];
      ev_cand[2][r][9].cid.index = 9;
      for (int p = 10; p < 16; p++) begin
        ev_cand[2][r][p] = make_cand(r, p, 6'b011011, 40 + p, 1'b1);
      end
      ev_cand[2][r][16] = ev_cand[2][r][0];
      ev_cand[2][r][16].cid.stype = 1;
      ev_cand[2][r][16].cid.index = 0;
      ev_cand[2][r][17] = ev_cand[2][r][15];
      ev_cand[2][r][17].cid.stype = 1;
      ev_cand[2][r][17].cid.index = 1;
      ev_cand[2][r][18] = ev_cand[2][r][17];
      ev_cand[2][r][18].cid.index = 2;
    end

    // event 3: quotas exactly reached, and one beyond in odd regions
    for (int r = 0; r < n_regions; r++) begin
      for (int s = 0; s < n_types; s++) begin
        int n;
        n = int'(cfg[ev_bank[3]].fit_quota[r][s]) + (r % 2);
        for (int i = 0; i < n && i < SeedsPerEngine; i++) begin
          int p;
          p = s * SeedsPerEngine + i;
          ev_cand[3][r][p] = make_cand(r, p, 6'b000111, 1000 + p, 1'b1);
        end
      end
    end

    // event 4: every position holds a distinct candidate
    for (int r = 0; r < n_regions; r++) begin
      for (int p = 0; p < n_pos; p++) begin
        ev_cand[4][r][p] = make_cand(r, p, 6'b011011, 2000 + p, 1'b1);
      end
    end

    // event 5: every position holds the same stubs
    for (int r = 0; r < n_regions; r++) begin
      for (int p = 0; p < n_pos; p++) begin
        ev_cand[5][r][p] = make_cand(r, p, 6'b101011, 7, 1'b1);
      end
    end

    // random events with few distinct stubs
    for (int e = 6; e < n_events; e++) begin
      for (int r = 0; r < n_regions; r++) begin
        for (int p = 0; p < n_pos; p++) begin
          if ($urandom_range(0, 99) < 70) begin
            logic [5:0] hit;
            hit = 6'($urandom_range(1, 63));
            if (e % 3 == 0) begin
              hit = 6'b000111;
            end
            ev_cand[e][r][p] =
                make_cand(r, p, hit, int'($urandom_range(0, 6)), $urandom_range(0, 99) < 80);
          end
        end
      end
    end
  endtask

  task automatic build_config();
    cfg[0] = DefaultConsts;
    cfg[1] = DefaultConsts;
    cfg[0].fit_quota[0][0] = 4'd6;
    cfg[0].fit_quota[0][1] = 4'd6;
    cfg[0].fit_quota[1][0] = 4'd0;
    cfg[0].fit_quota[1][1] = 4'd12;
    cfg[0].fit_quota[2][0] = 4'd12;
    cfg[0].fit_quota[2][1] = 4'd0;
    cfg[0].fit_quota[3][0] = 4'd3;
    cfg[0].fit_quota[3][1] = 4'd5;
    cfg[0].fit_quota[4][0] = 4'd0;
    cfg[0].fit_quota[4][1] = 4'd0;
    cfg[0].fit_quota[5][0] = 4'd1;
    cfg[0].fit_quota[5][1] = 4'd11;
    cfg[0].fit_quota[6][0] = 4'd4;
    cfg[0].fit_quota[6][1] = 4'd4;
    cfg[0].fit_quota[7][0] = 4'd11;
    cfg[0].fit_quota[7][1] = 4'd1;
    cfg[1].fit_quota[2][0] = 4'd2;
    cfg[1].fit_quota[2][1] = 4'd10;
    cfg[1].fit_quota[5][0] = 4'd0;
    cfg[1].fit_quota[5][1] = 4'd1;
  endtask

  // candidate buffer model, two pages, read latency two
  cand_t    cbuf       [          2] [Regions] [  NumPos];
  cand_rd_t rd_pipe    [ReadLatency] [Regions];

  // fit input capture per page
  int       wr_count   [          4] [Regions] [NumSlots];
  cand_t    wr_data    [          4] [Regions] [NumSlots];
  int       wr_last    [          4];

  int       cycle = 0;
  int       start_cycle[  NumEvents];
  int       reported   [  NumEvents];

  task automatic check_event(input int e);
    int page;
    page = e % 4;
    for (int r = 0; r < n_regions; r++) begin
      for (int k = 0; k < n_slots; k++) begin
        if (wr_count[page][r][k] != 1) begin
          fail($sformatf(
               "event %0d region %0d slot %0d written %0d times", e, r, k, wr_count[page][r][k]));
        end
        if (exp_slot[e][r][k].valid != wr_data[page][r][k].valid
            || (exp_slot[e][r][k].valid && exp_slot[e][r][k] != wr_data[page][r][k])) begin
          fail($sformatf(
               "event %0d region %0d slot %0d holds cid %h valid %0d, expected cid %h valid %0d",
               e,
               r,
               k,
               wr_data[page][r][k].cid,
               wr_data[page][r][k].valid,
               exp_slot[e][r][k].cid,
               exp_slot[e][r][k].valid
               ));
        end
      end
    end
    if (wr_last[page] >= start_cycle[e] + WriteDeadline) begin
      fail($sformatf(
           "event %0d last fit input write in cycle W+%0d", e, wr_last[page] - start_cycle[e]));
    end
    if (reported[e] != 1) begin
      fail($sformatf("event %0d reported %0d times", e, reported[e]));
    end
  endtask

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
  end

  initial begin
    int e;
    build_config();
    build_events();
    for (int i = 0; i < n_events; i++) begin
      expect_event(i);
      start_cycle[i] = FirstStart + SlotCycles * i;
      reported[i] = 0;
    end
    win = '0;
    for (int r = 0; r < n_regions; r++) begin
      cb_rd_data[r] = '0;
      for (int i = 0; i < n_latency; i++) begin
        rd_pipe[i][r] = '0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    e = 0;
    while (cycle < FirstStart + SlotCycles * NumEvents + WriteDeadline) begin
      @(negedge clk);

      // read data for requests of two cycles ago
      for (int r = 0; r < n_regions; r++) begin
        cand_rd_t rd;
        rd = rd_pipe[ReadLatency-1][r];
        cb_rd_data[r] = rd.valid ? cbuf[rd.page][r][rd.pos] : cand_t'($urandom());
        for (int i = n_latency - 1; i > 0; i--) begin
          rd_pipe[i][r] = rd_pipe[i-1][r];
        end
        rd_pipe[0][r] = cb_rd[r];
        if (cb_rd[r].valid) begin
          int w;
          w = (e > 0) ? start_cycle[e-1] : 0;
          if (cycle - w >= ReadDeadline) begin
            fail($sformatf("candidate read in cycle W+%0d", cycle - w));
          end
          if (32'(cb_rd[r].pos) >= NumPos) begin
            fail("candidate read beyond the buffer");
          end
        end
      end

      // fit input writes
      for (int r = 0; r < n_regions; r++) begin
        if (fit_wr[r].en) begin
          wr_count[fit_wr[r].page][r][fit_wr[r].slot]++;
          wr_data[fit_wr[r].page][r][fit_wr[r].slot] = fit_wr[r].cand;
          wr_last[fit_wr[r].page] = cycle;
        end
      end

      // reports
      if (rpt_valid) begin
        int re;
        re = -1;
        for (int i = 0; i < n_events; i++) begin
          if (32'(rpt_event) == (i % 256) && cycle > start_cycle[i]
              && cycle < start_cycle[i] + WriteDeadline) begin
            re = i;
          end
        end
        if (re < 0) begin
          fail($sformatf("report of event %0d in cycle %0d out of its window", rpt_event, cycle));
        end else begin
          reported[re]++;
          for (int r = 0; r < n_regions; r++) begin
            if (int'(rpt_guest[r]) != exp_guest[re][r]
                || int'(rpt_merge[r]) != exp_merge[re][r]) begin
              fail($sformatf(
                   "event %0d region %0d guests %0d merges %0d, expected %0d %0d",
                   re,
                   r,
                   rpt_guest[r],
                   rpt_merge[r],
                   exp_guest[re][r],
                   exp_merge[re][r]
                   ));
            end
            for (int s = 0; s < n_types; s++) begin
              if (int'(rpt_trunc[r][s]) != exp_trunc[re][r][s]) begin
                fail($sformatf(
                     "event %0d region %0d type %0d fit truncation %0d, expected %0d",
                     re,
                     r,
                     s,
                     rpt_trunc[r][s],
                     exp_trunc[re][r][s]
                     ));
              end
            end
          end
        end
      end

      // event checks at the deadline
      for (int i = 0; i < n_events; i++) begin
        if (cycle == start_cycle[i] + WriteDeadline) begin
          check_event(i);
        end
      end

      // window starts
      win = '0;
      if (e < n_events && cycle == start_cycle[e] - 1) begin
        for (int r = 0; r < n_regions; r++) begin
          for (int p = 0; p < n_pos; p++) begin
            cbuf[e%2][r][p] = ev_cand[e][r][p];
          end
        end
      end
      if (e < n_events && cycle == start_cycle[e]) begin
        win.start = 1'b1;
        win.desc.valid = 1'b1;
        win.desc.number = EvtW'(e);
        win.desc.bank = ev_bank[e];
        for (int r = 0; r < n_regions; r++) begin
          for (int k = 0; k < n_slots; k++) begin
            wr_count[e%4][r][k] = 0;
          end
        end
        wr_last[e%4] = 0;
        e++;
      end
    end

    if (errors == 0) begin
      int guests;
      int merges;
      int truncs;
      int admitted;
      guests   = 0;
      merges   = 0;
      truncs   = 0;
      admitted = 0;
      for (int i = 0; i < n_events; i++) begin
        for (int r = 0; r < n_regions; r++) begin
          guests += exp_guest[i][r];
          merges += exp_merge[i][r];
          for (int s = 0; s < n_types; s++) begin
            truncs += exp_trunc[i][r][s];
          end
          for (int k = 0; k < n_slots; k++) begin
            admitted += int'(exp_slot[i][r][k].valid);
          end
        end
      end
      $display("PASS admit: %0d events, %0d admitted, %0d guests, %0d merged, %0d truncated",
               NumEvents, admitted, guests, merges, truncs);
    end
    $finish;
  end

endmodule
