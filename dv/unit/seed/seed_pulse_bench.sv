module seed_pulse_bench
  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;
  import seed_tb_pkg::*;
#(
    parameter int unsigned NumRegions = 1,
    parameter int unsigned NumTypes   = 1,
    parameter int unsigned Seed       = 1
) ();

  localparam int unsigned NumMemories = NumRegions * MemsPerRegion;
  localparam int unsigned NumEngines = NumRegions * NumTypes;
  localparam int unsigned NumEvents = (NumEngines < 2) ? 3 : NumEngines + 1;
  localparam int unsigned FirstStart = 20;
  localparam int unsigned StreamFirst = 2;
  localparam int unsigned ReadAt = 90;
  localparam int unsigned WatchLast = 2 * SlotCycles;
  localparam int unsigned LastCycle =
      FirstStart + 2 * (GapEntries + NumCuts) * NumTypes + (NumEvents + 2) * SlotCycles;

  // design latencies: a pair issued at deadline time t is counted in cycle W + SeedLatency + t,
  // and the report pulses in cycle W + ReportCycle
  localparam int unsigned SeedLatency = 23;
  localparam int unsigned ReportCycle = 71;

  // one event per engine, each with a single compatible pair in that engine's memories
  int unsigned               start_at  [NumEvents];
  int unsigned               load_at   [NumEvents];
  int unsigned               target    [NumEvents];
  int unsigned               inner_at  [NumEvents];
  logic           [EvtW-1:0] number_of [NumEvents];
  type_consts_t              consts    [NumEvents] [NumSeedTypesMax];
  page_t                     pages     [NumEvents] [    NumMemories];
  engine_result_t            expected  [NumEvents];
  int                        responses;
  int                        uppers;
  int                        replays;
  gct_model                  model;
  slot_out                   model_out;

  `include "unit/seed/seed_dut.svh"

  task automatic build_event(int n, const_bank_t held);
    int inner_address;
    int outer_address;
    int phi;

    target[n] = n % NumEngines;
    inner_address = rand_range(n % 2, MemDepth - 1);
    outer_address = rand_range(0, MemDepth - 1);
    number_of[n] = EvtW'(n + 3);
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      consts[n][s] = random_consts();
      consts[n][s].pair_dphi = 200;
      consts[n][s].pair_dz = 200;
      consts[n][s].rinv_max = (1 << CutW) - 1;
      consts[n][s].z0_max = (1 << CutW) - 1;
      for (int i = 0; i < GapEntries; i++) begin
        consts[n][s].gap_recip[i] = int'(held.gap_recip[s][i]);
      end
    end

    /*verilator unroll_disable*/
    for (int m = 0; m < NumMemories; m++) begin
      pages[n][m].count = 0;
      for (int a = 0; a < MemDepth; a++) begin
        pages[n][m].entry[a] = noise();
      end
    end
    pages[n][inner_memory(target[n])].count = inner_address + 1;
    pages[n][outer_memory(target[n])].count = outer_address + 1;
    for (int a = 0; a < MemDepth; a++) begin
      pages[n][inner_memory(target[n])].entry[a] =
          make_stub(-20000, rand_range(-100, 100), rand_range(0, 4095));
      pages[n][outer_memory(target[n])].entry[a] =
          make_stub(20000, rand_range(-100, 100), rand_range(0, 4095));
    end
    phi = (n % 4 >= 2) ? 17000 : 1000;
    pages[n][inner_memory(target[n])].entry[inner_address] =
        make_stub(phi, rand_range(-100, 100), rand_range(0, 4095));
    pages[n][outer_memory(target[n])].entry[outer_address] =
        make_stub(phi + rand_range(-200, 200), rand_range(-100, 100), rand_range(0, 4095));

    // Every other event makes the inner stub just below the pair an upper-band copy, which is
    // fetched after the pair's inner stub, so the pair issues one cycle earlier. In every other
    // pair of events the pair lies above the upper edge and its outer stub is an upper-band copy,
    // so the pair is issued by the replay that follows the fetch of every inner stub.
    if (n % 2 == 1) begin
      pages[n][inner_memory(target[n])].entry[inner_address-1].phi = PhiStoredW'(30000);
      pages[n][inner_memory(target[n])].entry[inner_address-1].primary = 1'b0;
      uppers++;
    end
    if (n % 4 >= 2) begin
      pages[n][outer_memory(target[n])].entry[outer_address].primary = 1'b0;
      replays++;
    end

    // the pair issues after the primary inner stubs below it are fetched, or after every inner
    // stub for a replay
    inner_at[n] = 0;
    for (int a = 0; a < inner_address; a++) begin
      inner_at[n] += 32'(pages[n][inner_memory(target[n])].entry[a].primary);
    end
    if (n % 4 >= 2) begin
      inner_at[n] = inner_address + 1;
    end

    expected[n] = model_engine(
        model,
        model_out,
        to_bank(
            consts[n], DefaultConsts
        ),
        target[n] / NumTypes,
        target[n] % NumTypes,
        pages[n][inner_memory(
            target[n]
        )],
        pages[n][outer_memory(
            target[n])]
    );
    if (expected[n].seeds != 1) begin
      $display("FAIL event %0d does not hold exactly one seed", n);
      $fatal(1, "FAIL stimulus");
    end
  endtask

  // every cycle: only the target engine counts a seed, in the expected cycle
  task automatic check_outputs(int c);
    bit report_due;
    report_due = 1'b0;
    for (int n = 0; n < NumEvents; n++) begin
      int page;
      if (c == int'(start_at[n] + ReportCycle)) begin
        report_due = 1'b1;
        if (rpt_event !== number_of[n]) begin
          fail($sformatf("event %0d reported as %0d", n, rpt_event));
        end
      end
      if (c < int'(start_at[n]) + 1 || c > int'(start_at[n] + WatchLast)) begin
        continue;
      end
      page = number_of[n][0];
      for (int e = 0; e < NumEngines; e++) begin
        int want;
        want = (e == int'(target[n]) && c >= int'(start_at[n] + SeedLatency + inner_at[n] + 1))
             ? 1 : 0;
        if (int'(count[page][e/NumTypes][e%NumTypes]) != want) begin
          fail($sformatf(
               "event %0d cycle %0d engine %0d count %0d, expected %0d",
               n,
               c - int'(start_at[n]),
               e,
               count[page][e/NumTypes][e%NumTypes],
               want
               ));
        end
        if (want == 1 && c == int'(start_at[n] + SeedLatency + inner_at[n] + 1)) begin
          responses++;
        end
      end
    end
    if (rpt_valid !== report_due) begin
      fail($sformatf("report valid %0b in cycle %0d", rpt_valid, c));
    end
    if (rpt_valid) begin
      for (int e = 0; e < NumEngines; e++) begin
        if (rpt_pair_trunc[e/NumTypes][e%NumTypes] != '0
            || rpt_sbuf_trunc[e/NumTypes][e%NumTypes] != '0) begin
          fail($sformatf("truncation reported for engine %0d", e));
        end
      end
    end

    // seed read back two cycles after its request
    for (int n = 0; n < NumEvents; n++) begin
      if (c == int'(start_at[n] + ReadAt + ReadLatency)) begin
        if (rd_data[0][0] !== expected[n].seed[0]) begin
          fail($sformatf("event %0d seed %h, expected %h", n, rd_data[0][0], expected[n].seed[0]));
        end
      end
    end
  endtask

  task automatic drive_inputs(int c);
    win_t     next_win;
    seed_rd_t request;
    int       n;

    next_win = noise();
    next_win.start = 1'b0;
    n = event_at(c, 0);
    if (n >= 0) begin
      next_win.start = 1'b1;
      next_win.desc.valid = 1'b1;
      next_win.desc.number = number_of[n];
      next_win.desc.bank = n[0];
    end
    win <= next_win;
    for (int k = 0; k < NumEvents; k++) begin
      if (c == int'(load_at[k])) begin
        cfg[k%2] <= load_bank(consts[k], NumTypes);
      end
    end

    stream_event <= -1;
    for (int row = 0; row < MemRows; row++) begin
      if (event_at(c, int'(StreamFirst) + row) >= 0) begin
        stream_event <= event_at(c, int'(StreamFirst) + row);
        stream_row   <= row;
      end
    end

    // port 0 reads the target, port 1 an empty neighbour
    n = event_at(c, int'(ReadAt));
    for (int g = 0; g < GrantsPerCycle; g++) begin
      request = noise();
      request.valid = 1'b0;
      if (n >= 0) begin
        request.valid  = 1'b1;
        request.page   = number_of[n][0];
        request.region = RegionW'(((target[n] + g) % NumEngines) / NumTypes);
        request.tidx   = TypeW'(((target[n] + g) % NumEngines) % NumTypes);
        request.index  = '0;
      end
      rd[g] <= request;
    end
  endtask

  // the run seed of the make target draws a stimulus of its own
  int unsigned run_seed = 0;

  initial begin
    const_bank_t preload[2];
    const_bank_t held[2];
    int unsigned preload_done;

    void'($value$plusargs("SEED=%d", run_seed));
    void'($urandom(Seed + 1000 * run_seed));
    responses = 0;
    uppers = 0;
    replays = 0;
    model = new();
    model_out = new();

    // both banks loaded once before the first event, each with random reciprocals
    for (int b = 0; b < 2; b++) begin
      type_consts_t random_set[NumSeedTypesMax];
      for (int s = 0; s < NumSeedTypesMax; s++) begin
        random_set[s] = consts_of(DefaultConsts, s);
        random_set[s].gap_recip = random_consts().gap_recip;
      end
      preload[b] = load_bank(random_set, NumTypes);
    end
    held = preload;
    preload_done = 32'(count_writes(DefaultConsts, preload[0]))
        + 32'(count_writes(DefaultConsts, preload[1])) + LoadSettle;

    // Events start at the slot rate. Each writes only its cuts, into the bank that the previous
    // event does not use, once the last user of that bank is past its seeding deadline.
    for (int n = 0; n < NumEvents; n++) begin
      const_bank_t next;
      int unsigned ready;
      build_event(n, held[n%2]);
      next = load_bank(consts[n], NumTypes);
      load_at[n] = (n > 0) ? start_at[n-1] : preload_done;
      if (n >= 2 && load_at[n] < start_at[n-2] + BankBusy) begin
        load_at[n] = start_at[n-2] + BankBusy;
      end
      ready = load_at[n] + 32'(count_writes(held[n%2], next)) + LoadSettle;
      start_at[n] = (n > 0) ? start_at[n-1] + SlotCycles : FirstStart;
      if (n == 0 && start_at[n] < ready) begin
        start_at[n] = ready;
      end
      if (start_at[n] < ready) begin
        fail($sformatf("event %0d: the cuts of its bank take until cycle %0d, after its start",
                       n, ready));
      end
      held[n%2] = next;
    end

    reset_dut();
    cfg = preload;

    for (int c = 0; c < int'(LastCycle); c++) begin
      @(posedge clk);
      check_outputs(c - 1);
      drive_inputs(c);
    end

    if (responses != int'(NumEvents)) begin
      fail($sformatf("%0d responses for %0d events", responses, NumEvents));
    end
    if (uppers == 0 || replays == 0) begin
      fail("no event with an upper-band inner stub or no replayed pair");
    end
    $display("PASS seed unit pulse %0dx%0d, %0d events", NumRegions, NumTypes, NumEvents);
    $finish;
  end

  // watchdog
  initial begin
    repeat (LastCycle + 100) @(posedge clk);
    $display("FAIL watchdog");
    $fatal(1, "FAIL watchdog");
  end

endmodule
