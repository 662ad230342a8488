module arb_bench
  import gct_pkg::*;
  import gct_model_pkg::*;
#(
    parameter int unsigned NumRegions = 8,
    parameter int unsigned NumTypes = 2,
    parameter int unsigned NumMatchEngines = 16,
    parameter int unsigned NumEvents = 300,
    parameter int unsigned Seed = 1,
    // in a saturated run every requester asks for its whole buffer and the shares are checked,
    // NumEvents for each of the first SatSets weight sets
    parameter bit Saturate = 1'b0,
    parameter int unsigned SatSets = 1,
    localparam int unsigned MaxSatSets = 4,
    parameter logic [MaxSatSets-1:0][NumSeedTypesMax-1:0][WeightW-1:0] SatWeight = '0,
    // directed bank swaps that lower the weight below the carried credit, then random weights
    // up to 15 with swaps and rewrites of either bank
    parameter bit Swap = 1'b0
);

  localparam int unsigned NumReq = NumRegions * NumTypes;
  localparam int unsigned EngineW = (NumMatchEngines > 1) ? $clog2(NumMatchEngines) : 1;
  localparam int unsigned MaxGrants = MatchPasses * NumMatchEngines / gct_pkg::NumMatchEngines;
  localparam int unsigned PassesPerReq = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned GrantLead = 5;
  localparam int unsigned DoneLead = 62;
  localparam int unsigned MaxRoundGrants = MatchPasses;
  localparam int unsigned RegionGrants = MaxGrants / NumRegions;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                        start;
  logic                        page;
  logic                        bank;
  logic     [      SeedIdxW:0] count [    NumRegions] [NumTypes];
  logic     [     WeightW-1:0] weight[      NumTypes];
  logic     [ MatchQuotaW-1:0] quota [    NumRegions] [NumTypes];
  seed_rd_t                    grant [GrantsPerCycle];
  logic     [     EngineW-1:0] engine[GrantsPerCycle];
  logic     [SeedsPerPass-1:0] seeds [GrantsPerCycle];
  logic                        done;
  logic     [      SeedIdxW:0] trunc [    NumRegions] [NumTypes];
  logic     [      GrantW-1:0] grants[      NumTypes];

  gct_match_arb #(
      .NumRegions     (NumRegions),
      .NumTypes       (NumTypes),
      .NumMatchEngines(NumMatchEngines)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_i       (start),
      .page_i        (page),
      .bank_i        (bank),
      .count_i       (count),
      .weight_i      (weight),
      .quota_i       (quota),
      .grant_o       (grant),
      .grant_engine_o(engine),
      .grant_seeds_o (seeds),
      .done_o        (done),
      .trunc_o       (trunc),
      .grants_o      (grants)
  );

  int unsigned now = 0;

  task automatic fail(input string what);
    $display("FAIL %s (cycle %0d)", what, now);
    $fatal(1);
  endtask

  // reference, the grant loop of the specification
  typedef struct {
    int unsigned cycle;
    int unsigned port;
    int unsigned region;
    int unsigned stype;
    int unsigned pass;
    int unsigned engine;
    int unsigned seeds;
    int unsigned page;
    int unsigned set;
  } grant_t;

  int unsigned ref_ptr[NumRegions];
  int unsigned ref_credit[NumRegions];
  int unsigned clamps = 0;
  gct_model model = new();

  grant_t expected[$];
  int unsigned expected_trunc[NumReq];
  int unsigned expected_grants[NumTypes];
  int unsigned max_wait;
  bit bound_reached = 1'b0;
  bit bound_in_step = 1'b0;
  int unsigned round_grants;
  int unsigned sat_set = 0;
  longint unsigned type_grants[MaxSatSets][NumTypes];

  function automatic int unsigned min3(int unsigned a, int unsigned b, int unsigned c);
    int unsigned m;
    m = (a < b) ? a : b;
    return (m < c) ? m : c;
  endfunction

  task automatic model_event(input int unsigned start_cycle, input int unsigned event_page,
                             input int unsigned n[NumReq], input int unsigned w[NumTypes],
                             input int unsigned qt[NumReq], output int unsigned granted);
    int unsigned e[NumReq];
    int unsigned need[NumReq];
    int unsigned done_passes[NumReq];
    int unsigned since[NumReq];
    int unsigned owner[MaxGrants];
    bit used[MaxGrants];
    int unsigned model_need[$];
    int unsigned model_weight[$];
    int unsigned model_order[$];
    int unsigned model_slots[$];
    int unsigned order[$];
    int unsigned slots[$];
    bit bound_open;
    int unsigned bound_cycle;

    granted = 0;
    bound_open = 1'b0;
    bound_cycle = 0;
    round_grants = 0;
    for (int s = 0; s < NumTypes; s++) begin
      expected_grants[s] = 0;
      round_grants += w[s];
    end
    for (int q = 0; q < NumReq; q++) begin
      e[q] = min3(n[q], qt[q], SeedsPerEngine);
      need[q] = (e[q] + SeedsPerPass - 1) / SeedsPerPass;
      done_passes[q] = 0;
      since[q] = 0;
      model_need.push_back(need[q]);
      model_weight.push_back(w[q%NumTypes]);
    end
    for (int i = 0; i < MaxGrants; i++) begin
      used[i] = 1'b0;
    end
    model.grant(model_need, model_weight, model_order, model_slots, NumRegions, MaxGrants);

    // each region on its own grants j * NumRegions + r
    for (int r = 0; r < NumRegions; r++) begin
      int unsigned j;
      int unsigned left[NumTypes];
      int unsigned pending;

      pending = 0;
      for (int s = 0; s < NumTypes; s++) begin
        left[s] = need[r*NumTypes+s];
        pending += left[s];
      end

      // carried credit cut to the weight of this event
      if (ref_credit[r] > w[ref_ptr[r]]) begin
        ref_credit[r] = w[ref_ptr[r]];
        clamps++;
      end

      j = 0;
      while (j < RegionGrants && pending > 0) begin
        int unsigned s;
        s = ref_ptr[r];
        if (left[s] == 0) begin
          ref_credit[r] = 0;
          ref_ptr[r] = (s + 1) % NumTypes;
          continue;
        end
        if (ref_credit[r] == 0) begin
          ref_credit[r] = w[s];
        end
        owner[j*NumRegions+r] = r * NumTypes + s;
        used[j*NumRegions+r] = 1'b1;
        left[s]--;
        pending--;
        ref_credit[r]--;
        j++;
        if (ref_credit[r] == 0 || left[s] == 0) begin
          ref_credit[r] = 0;
          ref_ptr[r] = (s + 1) % NumTypes;
        end
      end
    end

    // grants in the order of their numbers, each in cycle g div 2 to engine g mod 16
    for (int number = 0; number < MaxGrants; number++) begin
      int unsigned q;
      grant_t g;
      if (!used[number]) begin
        continue;
      end
      q = owner[number];

      g.cycle  = start_cycle + GrantLead + number * PassCycles / NumMatchEngines;
      g.engine = number % NumMatchEngines;
      g.port   = (NumMatchEngines > 1) ? g.engine % 2 : 0;
      g.region = q / NumTypes;
      g.stype  = q % NumTypes;
      g.pass   = done_passes[q];
      g.seeds  = 0;
      for (int k = 0; k < SeedsPerPass; k++) begin
        if (g.pass * SeedsPerPass + k < e[q]) begin
          g.seeds |= 1 << k;
        end
      end
      g.page = event_page;
      g.set  = sat_set;
      if (bound_open && g.cycle == bound_cycle) begin
        bound_in_step = 1'b1;
      end
      bound_open = 1'b0;
      expected.push_back(g);
      order.push_back(q);
      slots.push_back(number);

      // grants of its own region seen by each requester since its last grant
      if (since[q] > max_wait) begin
        max_wait = since[q];
      end
      if (since[q] >= round_grants && !Saturate) begin
        fail($sformatf("reference wait %0d exceeds the round of %0d", since[q], round_grants));
      end
      if (since[q] == round_grants - 1) begin
        bound_reached = 1'b1;
        bound_open = 1'b1;
        bound_cycle = g.cycle;
      end
      for (int o = 0; o < NumReq; o++) begin
        if (o / NumTypes == q / NumTypes) begin
          since[o] = (o == q) ? 0 : since[o] + 1;
        end
      end
      expected_grants[q%NumTypes]++;
      done_passes[q]++;
      granted++;
    end

    if (order != model_order || slots != model_slots) begin
      fail($sformatf(
           "grant loop and reference model differ, %0d and %0d grants",
           order.size(),
           model_order.size()
           ));
    end
    for (int r = 0; r < NumRegions; r++) begin
      if (ref_ptr[r] != model.arb_ptr[r] || ref_credit[r] != model.arb_credit[r]) begin
        fail($sformatf("pointer or credit of region %0d differs from the reference model", r));
      end
    end

    for (int q = 0; q < NumReq; q++) begin
      int unsigned got;
      got = done_passes[q] * SeedsPerPass;
      if (got > e[q]) begin
        got = e[q];
      end
      expected_trunc[q] = n[q] - got;
    end
  endtask

  // monitor
  int unsigned errors = 0;
  int unsigned seen_grants = 0;
  int unsigned done_expected_cycle = 0;
  bit done_pending = 1'b0;

  always @(posedge clk) begin
    now <= now + 1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < GrantsPerCycle; p++) begin
        if (grant[p].valid) begin
          grant_t g;
          if (expected.size() == 0) begin
            fail($sformatf("unexpected grant on port %0d", p));
          end
          g = expected.pop_front();
          if (g.cycle != now || g.port != p || g.region != grant[p].region
              || g.stype != grant[p].tidx || g.pass * SeedsPerPass != grant[p].index
              || g.engine != engine[p] || g.seeds != seeds[p] || g.page != grant[p].page) begin
            fail($sformatf(
                 {
                   "grant %0d: expected cycle %0d port %0d r%0d s%0d pass %0d ",
                   "engine %0d seeds %b page %0d, seen port %0d r%0d s%0d index %0d ",
                   "engine %0d seeds %b page %0d"
                 },
                 seen_grants,
                 g.cycle,
                 g.port,
                 g.region,
                 g.stype,
                 g.pass,
                 g.engine,
                 g.seeds,
                 g.page,
                 p,
                 grant[p].region,
                 grant[p].tidx,
                 grant[p].index,
                 engine[p],
                 seeds[p],
                 grant[p].page
                 ));
          end
          type_grants[g.set][grant[p].tidx]++;
          seen_grants++;
        end
      end
      if (expected.size() != 0 && expected[0].cycle < now) begin
        fail($sformatf("missing grant, expected in cycle %0d", expected[0].cycle));
      end
      if (done) begin
        if (!done_pending || now != done_expected_cycle) begin
          fail("report out of place");
        end
        done_pending = 1'b0;
        for (int r = 0; r < NumRegions; r++) begin
          for (int s = 0; s < NumTypes; s++) begin
            if (trunc[r][s] != expected_trunc[r*NumTypes+s]) begin
              fail($sformatf(
                   "truncation r%0d s%0d: expected %0d, seen %0d",
                   r,
                   s,
                   expected_trunc[r*NumTypes+s],
                   trunc[r][s]
                   ));
            end
          end
        end
        for (int s = 0; s < NumTypes; s++) begin
          if (grants[s] != expected_grants[s]) begin
            fail($sformatf(
                 "grants of type %0d: expected %0d, seen %0d", s, expected_grants[s], grants[s]));
          end
        end
      end
    end
  end

  // watchdog
  initial begin
    repeat (NumEvents * SatSets * 120 + 2000) @(posedge clk);
    $display("FAIL watchdog");
    $fatal(1);
  end

  // stimulus
  int unsigned weights[2][NumTypes];

  function automatic void draw_weights(input int unsigned b);
    int unsigned budget;
    int unsigned most;
    budget = MaxRoundGrants / NumRegions;
    most   = Swap ? 15 : 4;
    for (int s = 0; s < NumTypes; s++) begin
      int unsigned room;
      room = budget - (NumTypes - 1 - s);
      weights[b][s] = 1 + $urandom_range(0, (room > most ? most : room) - 1);
      budget -= weights[b][s];
    end
    weights[b][$urandom_range(0, NumTypes-1)] = 1;
  endfunction

  task automatic start_event(input int unsigned n[NumReq], input int unsigned qt[NumReq],
                             input int unsigned w[NumTypes], input int unsigned b,
                             input int unsigned event_number, input int unsigned gap);
    int unsigned start_cycle;
    int unsigned granted;

    repeat (gap) @(negedge clk);
    start_cycle = now;
    start = 1'b1;
    page = event_number[0];
    bank = b[0];
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        count[r][s] = (SeedIdxW + 1)'(n[r*NumTypes+s]);
        quota[r][s] = MatchQuotaW'(qt[r*NumTypes+s]);
      end
    end
    for (int s = 0; s < NumTypes; s++) begin
      weight[s] = WeightW'(w[s]);
    end

    model_event(start_cycle, event_number % 2, n, w, qt, granted);
    done_expected_cycle = start_cycle + DoneLead;
    done_pending = 1'b1;

    @(negedge clk);
    start = 1'b0;
  endtask

  task automatic run_event(input int unsigned kind, input int unsigned event_number,
                           input int unsigned gap);
    int unsigned n [  NumReq];
    int unsigned qt[  NumReq];
    int unsigned w [NumTypes];
    int unsigned b;

    // either bank may be rewritten, whatever credit is carried
    b = $urandom_range(0, 1);
    if (!Saturate && $urandom_range(0, 7) == 0) begin
      draw_weights(b);
    end
    for (int s = 0; s < NumTypes; s++) begin
      w[s] = Saturate ? 32'(SatWeight[sat_set][s]) : weights[b][s];
    end

    for (int q = 0; q < NumReq; q++) begin
      case (kind)
        0: begin
          n[q]  = $urandom_range(0, SeedsPerEngine);
          qt[q] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 31) : SeedsPerEngine;
        end
        1: begin
          // quota reached exactly
          qt[q] = $urandom_range(0, SeedsPerEngine);
          n[q]  = qt[q] + $urandom_range(0, SeedsPerEngine - qt[q]);
        end
        2: begin
          n[q]  = 0;
          qt[q] = SeedsPerEngine;
        end
        3: begin
          // one quantum each, so the last requester waits for every other one
          n[q]  = SeedsPerPass * ((w[q%NumTypes] < PassesPerReq) ? w[q%NumTypes] : PassesPerReq);
          qt[q] = SeedsPerEngine;
        end
        default: begin
          n[q]  = SeedsPerEngine;
          qt[q] = 31;
        end
      endcase
    end

    start_event(n, qt, w, b, event_number, gap);
  endtask

  // Each region owns three of the 14 grants, and grants 12 and 13 stay unused. Bank 0 weighs
  // seed type 0 at 8 and bank 1 at 1 or 2. Event 0 leaves a credit of 5 in every region, and
  // event 2 in regions 0 and 1, whose types 3 to 7 have no seeds. Events 1 and 3 start on the
  // other bank with that credit above the new weight.
  task automatic run_swaps();
    int unsigned n[4][NumReq];
    int unsigned qt[NumReq];
    int unsigned w[4][NumTypes];
    int unsigned b[4];
    int unsigned ptr_after[4][4];
    int unsigned credit_after[4][4];
    int unsigned clamps_after[4];

    if (NumRegions != 4 || NumTypes != 8 || MaxGrants != 14) begin
      fail("the directed swaps need 4 regions, 8 seed types and 2 match engines");
    end

    for (int q = 0; q < NumReq; q++) begin
      for (int i = 0; i < 4; i++) begin
        n[i][q] = SeedsPerEngine;
      end
      qt[q] = 31;
      if (q < 2 * NumTypes && q % NumTypes >= 3) begin
        n[2][q] = 0;
      end
    end
    for (int s = 0; s < NumTypes; s++) begin
      w[0][s] = (s == 0) ? 8 : 1;
      w[1][s] = 1;
      w[2][s] = (s == 0) ? 8 : 1;
      w[3][s] = (s == 0) ? 2 : 1;
    end
    b = '{0, 1, 0, 1};
    ptr_after = '{'{0, 0, 0, 0}, '{3, 3, 3, 3}, '{0, 0, 6, 6}, '{2, 2, 0, 0}};
    credit_after = '{'{5, 5, 5, 5}, '{0, 0, 0, 0}, '{5, 5, 0, 0}, '{0, 0, 1, 1}};
    clamps_after = '{0, 4, 4, 6};

    for (int i = 0; i < 4; i++) begin
      weights[b[i]] = w[i];
      start_event(n[i], qt, w[i], b[i], i, SlotCycles - 1);
      for (int r = 0; r < NumRegions; r++) begin
        if (ref_ptr[r] != ptr_after[i][r] || ref_credit[r] != credit_after[i][r]) begin
          fail($sformatf(
               "directed event %0d leaves pointer %0d and credit %0d in region %0d",
               i,
               ref_ptr[r],
               ref_credit[r],
               r
               ));
        end
      end
      if (clamps != clamps_after[i]) begin
        fail($sformatf("%0d credit cuts after directed event %0d", clamps, i));
      end
    end
  endtask

  // Weights of 1 and every requester full, so that the requester at the pointer waits exactly
  // one round for its second pass and other grants follow it in the same step.
  task automatic run_full_rounds(input int unsigned first_event);
    int unsigned n [  NumReq];
    int unsigned qt[  NumReq];
    int unsigned b;

    for (int i = 0; i < 2; i++) begin
      b = $urandom_range(0, 1);
      for (int s = 0; s < NumTypes; s++) begin
        weights[b][s] = 1;
      end
      for (int q = 0; q < NumReq; q++) begin
        n[q]  = SeedsPerEngine;
        qt[q] = SeedsPerEngine;
      end
      start_event(n, qt, weights[b], b, first_event + i, SlotCycles - 1);
    end
  endtask

  initial begin
    int unsigned kinds[5];
    int unsigned run_seed;

    // the run seed gives each bench its own stimulus on every seed
    run_seed = 1;
    void'($value$plusargs("SEED=%d", run_seed));
    void'($urandom(Seed * 1000 + run_seed));
    start = 1'b0;
    page  = 1'b0;
    bank  = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        count[r][s] = '0;
        quota[r][s] = '0;
      end
    end
    for (int s = 0; s < NumTypes; s++) begin
      weight[s] = WeightW'(1);
    end
    draw_weights(0);
    draw_weights(1);
    for (int r = 0; r < NumRegions; r++) begin
      ref_ptr[r] = 0;
      ref_credit[r] = 0;
    end
    max_wait = 0;
    for (int k = 0; k < MaxSatSets; k++) begin
      for (int s = 0; s < NumTypes; s++) begin
        type_grants[k][s] = 0;
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    if (Swap) begin
      run_swaps();
    end

    kinds = '{0, 0, 0, 0, 0};
    for (int i = Swap ? 4 : 0; i < NumEvents * SatSets; i++) begin
      int unsigned kind;
      int unsigned roll;
      sat_set = i / NumEvents;
      if (Saturate) begin
        kind = 4;
      end else begin
        roll = $urandom_range(0, 9);
        kind = (roll < 5) ? 0 : (roll < 7) ? 1 : (roll < 8) ? 2 : 3;
      end
      kinds[kind]++;
      run_event(kind, i, SlotCycles - 1 + (($urandom_range(0, 5) == 0) ? $urandom_range(0, 40
                ) : 0));
    end

    if (!Saturate && !Swap) begin
      run_full_rounds(NumEvents);
    end

    repeat (SlotCycles + 8) @(negedge clk);
    if (expected.size() != 0 || done_pending) begin
      fail("grants or report left over");
    end

    // some event waits a whole round, unless a round of weights 1 exceeds the grant limit
    if (!Saturate && NumTypes <= RegionGrants && !bound_reached) begin
      fail("no event waited a whole round");
    end
    if (!Saturate && !Swap && NumTypes < RegionGrants && NumMatchEngines > PassCycles
        && !bound_in_step) begin
      fail("no grant that waited a whole round had another grant after it in its step");
    end
    $display(
        "grants %0d, longest wait %0d grants, %0d credit cuts, events by kind %0d %0d %0d %0d %0d",
        seen_grants, max_wait, clamps, kinds[0], kinds[1], kinds[2], kinds[3], kinds[4]);

    // shares of the grants seen, against the weight shares
    for (int k = 0; Saturate && k < int'(SatSets); k++) begin
      longint unsigned total;
      int unsigned weight_sum;
      total = 0;
      weight_sum = 0;
      for (int s = 0; s < NumTypes; s++) begin
        total += type_grants[k][s];
        weight_sum += 32'(SatWeight[k][s]);
      end
      for (int s = 0; s < NumTypes; s++) begin
        real share;
        real target;
        share  = real'(type_grants[k][s]) / real'(total);
        target = real'(32'(SatWeight[k][s])) / real'(weight_sum);
        $display("set %0d type %0d: weight %0d, share %0.4f, target %0.4f", k, s, SatWeight[k][s],
                 share, target);
        if (share < 0.95 * target || share > 1.05 * target) begin
          fail($sformatf("share of type %0d off its weight in set %0d", s, k));
        end
      end
    end

    $display("PASS arb, %0d events", NumEvents * SatSets);
    $finish;
  end

endmodule
