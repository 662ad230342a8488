module cand_buf_bench
  import gct_pkg::*;
#(
    parameter int unsigned Types = NumSeedTypes,
    parameter int unsigned NumEvents = 200
);

  localparam int unsigned Regions = NumRegions;
  localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass);
  localparam int unsigned PassesPerType = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned Positions = Types * SeedsPerEngine;
  localparam int unsigned RowsPerPage = Types * PassesPerType;
  localparam int unsigned EventRows = Regions * RowsPerPage;
  // Rows of grant pair c reach the buffer in cycle FirstRow + c of the match window, and
  // admission reads the rows of the event from cycle AdmitRead on. Random reads of the page
  // start in the next window once half a page of queued rows can have drained after the last row.
  localparam int unsigned FirstRow = 20;
  localparam int unsigned GrantCycles = MatchPasses / GrantsPerCycle;
  localparam int unsigned AdmitRead = WinAdmit - WinMatch + 1;
  localparam int unsigned ReadsFrom = FirstRow + GrantCycles + RowsPerPage / 2 - SlotCycles;
  localparam int unsigned Watchdog = (NumEvents + 8) * (SlotCycles + 8) + 4 * Positions + 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  logic                         clear;
  logic                         clear_page;
  logic                         wr_valid   [GrantsPerCycle];
  logic      [     RegionW-1:0] wr_region  [GrantsPerCycle];
  logic                         wr_page    [GrantsPerCycle];
  logic      [       TypeW-1:0] wr_stype   [GrantsPerCycle];
  logic      [       PassW-1:0] wr_pass    [GrantsPerCycle];
  logic      [SeedsPerPass-1:0] wr_seeds   [GrantsPerCycle];
  cand_t     [SeedsPerPass-1:0] wr_cand    [GrantsPerCycle];
  cand_rd_t                     rd         [       Regions];
  cand_row_t                    rd_data    [       Regions];

  gct_cand_buf #(
      .NumRegions(Regions),
      .NumTypes  (Types)
  ) u_dut (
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
      .rd_i        (rd),
      .rd_data_o   (rd_data)
  );

  // reference, the stored word of every position and its valid bit
  cand_t ref_cand [Regions][CandPages][Positions];
  logic  ref_valid[Regions][CandPages][Positions];

  function automatic cand_row_t expected(int unsigned region, cand_rd_t read);
    cand_row_t want;
    want = '0;
    if (read.valid && 32'(read.row) < RowsPerPage) begin
      for (int k = 0; k < SeedsPerPass; k++) begin
        int unsigned pos;
        pos = 32'(read.row) * SeedsPerPass + k;
        if (ref_valid[region][read.page][pos]) begin
          want[k]            = ref_cand[region][read.page][pos];
          want[k].valid      = 1'b1;
          want[k].cid.region = RegionW'(region);
          want[k].cid.stype  = TypeW'(pos / SeedsPerEngine);
          want[k].cid.index  = SeedIdxW'(pos % SeedsPerEngine);
        end
      end
    end
    return want;
  endfunction

  cand_row_t want_q [2]                 [Regions];
  logic      check_q[2] = '{1'b0, 1'b0};

  always @(posedge clk) begin
    for (int r = 0; r < Regions; r++) begin
      want_q[0][r] <= expected(r, rd[r]);
      want_q[1][r] <= want_q[0][r];
    end
    check_q[0] <= rst_n;
    check_q[1] <= check_q[0];
    if (rst_n) begin
      if (clear) begin
        for (int r = 0; r < Regions; r++) begin
          for (int i = 0; i < Positions; i++) begin
            ref_valid[r][clear_page][i] = 1'b0;
          end
        end
      end
      for (int p = 0; p < GrantsPerCycle; p++) begin
        if (wr_valid[p]) begin
          for (int k = 0; k < SeedsPerPass; k++) begin
            int unsigned pos;
            pos = 32'(wr_stype[p]) * SeedsPerEngine + 32'(wr_pass[p]) * SeedsPerPass + k;
            ref_cand[wr_region[p]][wr_page[p]][pos] = wr_cand[p][k];
            if (wr_seeds[p][k]) begin
              ref_valid[wr_region[p]][wr_page[p]][pos] = wr_cand[p][k].valid;
            end
          end
        end
      end
    end
  end

  // checks
  int unsigned now = 0;
  int unsigned rows_checked = 0;
  int unsigned cands_seen = 0;
  int unsigned double_writes = 0;
  int unsigned same_row_reads = 0;
  int unsigned queue_full = 0;
  int unsigned queue_most = 0;
  int unsigned admission_rows = 0;

  task automatic fail(input string what);
    $display("FAIL %s (cycle %0d)", what, now);
    $fatal(1, "FAIL %s", what);
  endtask

  function automatic string cand_text(cand_t cand);
    return $sformatf(
        "valid %0d cid %0d/%0d/%0d par %h hit %b stub %h",
        cand.valid,
        cand.cid.region,
        cand.cid.stype,
        cand.cid.index,
        cand.par,
        cand.hit,
        cand.stub
    );
  endfunction

  always @(negedge clk) begin
    now++;
    if (check_q[1]) begin
      for (int r = 0; r < Regions; r++) begin
        for (int k = 0; k < SeedsPerPass; k++) begin
          if (rd_data[r][k] != want_q[1][r][k]) begin
            $display("expected %s", cand_text(want_q[1][r][k]));
            $display("seen     %s", cand_text(rd_data[r][k]));
            fail($sformatf("read data of region %0d position %0d of the row", r, k));
          end
          cands_seen += 32'(want_q[1][r][k].valid);
        end
        rows_checked++;
      end
    end
    queue_full += 32'(&u_dut.used_q);
    if ($countones(u_dut.used_q) > queue_most) begin
      queue_most = $countones(u_dut.used_q);
    end
  end

  // stimulus
  function automatic cand_t random_cand();
    logic [$bits(cand_t)-1:0] bits;
    bits = '0;
    for (int i = 0; i < $bits(cand_t); i += 32) begin
      bits = (bits << 32) | $bits(cand_t)'($urandom());
    end
    return cand_t'(bits);
  endfunction

  task automatic idle_ports();
    clear = 1'b0;
    clear_page = 1'b0;
    for (int p = 0; p < GrantsPerCycle; p++) begin
      wr_valid[p]  = 1'b0;
      wr_region[p] = '0;
      wr_page[p]   = 1'b0;
      wr_stype[p]  = '0;
      wr_pass[p]   = '0;
      wr_seeds[p]  = '0;
      for (int k = 0; k < SeedsPerPass; k++) begin
        wr_cand[p][k] = '0;
      end
    end
    for (int r = 0; r < Regions; r++) begin
      rd[r] = '0;
    end
  endtask

  task automatic drive_write(int unsigned port, int unsigned region, logic page, int unsigned row,
                             logic [SeedsPerPass-1:0] seeds);
    wr_valid[port]  = 1'b1;
    wr_region[port] = RegionW'(region);
    wr_page[port]   = page;
    wr_stype[port]  = TypeW'(row / PassesPerType);
    wr_pass[port]   = PassW'(row % PassesPerType);
    wr_seeds[port]  = seeds;
    for (int k = 0; k < SeedsPerPass; k++) begin
      wr_cand[port][k] = random_cand();
    end
  endtask

  function automatic logic [SeedsPerPass-1:0] random_seeds();
    return ($urandom_range(0, 3) == 0) ? SeedsPerPass'($urandom()) : '1;
  endfunction

  task automatic read(int unsigned region, logic page, int unsigned row);
    rd[region] = '{valid: 1'b1, page: page, row: CandRowW'(row)};
  endtask

  // every row of both pages reads empty between reset and the first clear, also beyond the
  // rows of a page
  task automatic reset_reads();
    for (int pg = 0; pg < CandPages; pg++) begin
      for (int i = 0; i < 2 ** CandRowW; i++) begin
        @(negedge clk);
        for (int r = 0; r < Regions; r++) begin
          read(r, 1'(pg), (i + r) % (2 ** CandRowW));
        end
      end
    end
    @(negedge clk);
    idle_ports();
  endtask

  // page 0 then page 1, one cycle each
  task automatic clear_both_pages();
    @(negedge clk);
    idle_ports();
    clear = 1'b1;
    clear_page = 1'b0;
    @(negedge clk);
    clear_page = 1'b1;
    @(negedge clk);
    idle_ports();
  endtask

  // Two rows of one region in one cycle, a pass pair of one seed type and then the last pass of
  // type 0 with the first of type 1 while the first queued row still waits, then two rows of
  // another region while the first region drains. Every row is read back after the drain.
  task automatic directed();
    clear_both_pages();
    drive_write(0, 2, 1'b0, 1, '1);
    drive_write(1, 2, 1'b0, 2, '1);
    @(negedge clk);
    idle_ports();
    drive_write(0, 2, 1'b0, PassesPerType - 1, '1);
    drive_write(1, 2, 1'b0, PassesPerType, '1);
    @(negedge clk);
    idle_ports();
    drive_write(0, 6, 1'b0, 0, '1);
    drive_write(1, 6, 1'b0, RowsPerPage - 1, '1);
    double_writes += 3;
    @(negedge clk);
    idle_ports();
    @(negedge clk);
    read(2, 1'b0, 1);
    read(6, 1'b0, 0);
    @(negedge clk);
    read(2, 1'b0, 2);
    read(6, 1'b0, RowsPerPage - 1);
    @(negedge clk);
    idle_ports();
    read(2, 1'b0, PassesPerType - 1);
    @(negedge clk);
    read(2, 1'b0, PassesPerType);
    @(negedge clk);
    idle_ports();
    repeat (3) @(negedge clk);
  endtask

  // Rows of both pages wait for one region at once. The page 0 row holds the lowest slot and
  // is written first, so page 0 can be read while the page 1 row still waits.
  task automatic two_page_queue();
    clear_both_pages();
    drive_write(0, 3, 1'b0, 0, '1);
    drive_write(1, 3, 1'b0, 1, '1);
    @(negedge clk);
    idle_ports();
    drive_write(0, 3, 1'b1, 0, '1);
    drive_write(1, 3, 1'b1, 1, '1);
    double_writes += 2;
    @(negedge clk);
    idle_ports();
    @(negedge clk);
    read(3, 1'b0, 1);
    @(negedge clk);
    read(3, 1'b0, 0);
    @(negedge clk);
    idle_ports();
    read(3, 1'b1, 1);
    @(negedge clk);
    idle_ports();
    repeat (3) @(negedge clk);
  endtask

  // The worst burst of the schedule. One region takes all its rows two a cycle in the last grant
  // cycles of an event, after single rows of the other regions, and again in the first grant
  // cycles of the next event. Its row 0 comes last on port 1, so it waits longest, and it is read
  // in the first cycle from which admission may read the page. The whole page follows in order.
  task automatic worst_burst(int unsigned region);
    int unsigned burst_first;
    int unsigned first_read;
    int unsigned next_other;
    int unsigned next_burst;
    int unsigned waiting;

    clear_both_pages();
    burst_first = FirstRow + GrantCycles - RowsPerPage / 2;
    first_read = FirstRow + GrantCycles + RowsPerPage / 2;
    next_other = 0;
    next_burst = 0;
    waiting = 0;
    for (int unsigned cycle = 0; cycle < 2 * SlotCycles; cycle++) begin
      @(negedge clk);
      idle_ports();
      if (cycle % SlotCycles == 0) begin
        clear = 1'b1;
        clear_page = 1'(cycle / SlotCycles);
      end

      // other regions one row each on the two ports, then the burst in falling row order
      if (cycle >= FirstRow && cycle < burst_first) begin
        for (int p = 0; p < GrantsPerCycle; p++) begin
          int unsigned other;
          other = (region + 1 + (2 * next_other + p) % (Regions - 1)) % Regions;
          drive_write(p, other, 1'b0, next_other % RowsPerPage, '1);
        end
        next_other++;
      end else if (cycle >= burst_first && cycle < FirstRow + GrantCycles) begin
        for (int p = 0; p < GrantsPerCycle; p++) begin
          drive_write(p, region, 1'b0, RowsPerPage - 1 - 2 * next_burst - p, '1);
        end
        next_burst++;
        double_writes++;
      end

      // the next event's burst of the same region
      if (cycle >= SlotCycles + FirstRow && cycle < SlotCycles + FirstRow + RowsPerPage / 2) begin
        for (int p = 0; p < GrantsPerCycle; p++) begin
          drive_write(p, region, 1'b1, 2 * (cycle - SlotCycles - FirstRow) + p, '1);
        end
        double_writes++;
      end

      if (cycle == FirstRow + GrantCycles) begin
        waiting = $countones(u_dut.used_q);
      end
      if (cycle == first_read - 1) begin
        logic row_waits;
        row_waits = 1'b0;
        for (int i = 0; i < u_dut.QueueRows; i++) begin
          row_waits |= u_dut.used_q[i] && u_dut.slot_page_q[i] == 1'b0;
        end
        if (!row_waits) begin
          fail("the worst burst was not reached, no row waits before the first read");
        end
      end
      if (cycle == first_read) begin
        read(region, 1'b0, 0);
      end else if (cycle > first_read && cycle <= first_read + RowsPerPage) begin
        for (int r = 0; r < Regions; r++) begin
          read(r, 1'b0, cycle - first_read - 1);
        end
      end
    end
    @(negedge clk);
    idle_ports();
    repeat (RowsPerPage) @(negedge clk);
    if (waiting != RowsPerPage / 2) begin
      fail($sformatf(
           "the worst burst was not reached, %0d rows waiting, expected %0d",
           waiting,
           RowsPerPage / 2
           ));
    end
  endtask

  // Rows of one event in grant order, two a cycle. A burst gives one region all its rows in a
  // row, at the start or at the end of the grants, the rest of the grants going to random rows
  // of the other regions. Otherwise the rows are a random subset of every region's rows, in
  // random order or grouped by region.
  typedef enum int unsigned {
    ORDER_RANDOM,
    ORDER_GROUPED,
    ORDER_BURST_START,
    ORDER_BURST_END,
    ORDER_SPARSE
  } order_e;

  int unsigned grants            [$];
  int unsigned carry             [$];
  logic        carry_page = 1'b0;

  task automatic plan_event(order_e order, int unsigned burst_region);
    int unsigned others[$];
    int unsigned regions[Regions];
    int unsigned rows[RowsPerPage];
    int unsigned burst[$];

    grants.delete();
    case (order)
      ORDER_BURST_START, ORDER_BURST_END: begin
        for (int i = 0; i < EventRows; i++) begin
          if (i / RowsPerPage == burst_region) begin
            burst.push_back(i);
          end else begin
            others.push_back(i);
          end
        end
        burst.shuffle();
        others.shuffle();
        if (order == ORDER_BURST_START) begin
          grants = burst;
        end
        while (grants.size() + (order == ORDER_BURST_END ? burst.size() : 0) < MatchPasses
               && others.size() > 0) begin
          grants.push_back(others.pop_front());
        end
        if (order == ORDER_BURST_END) begin
          grants = {grants, burst};
        end
      end
      ORDER_GROUPED: begin
        for (int r = 0; r < Regions; r++) begin
          regions[r] = r;
        end
        regions.shuffle();
        for (int r = 0; r < Regions && grants.size() < MatchPasses; r++) begin
          for (int i = 0; i < RowsPerPage; i++) begin
            rows[i] = i;
          end
          rows.shuffle();
          for (int i = 0; i < RowsPerPage && grants.size() < MatchPasses; i++) begin
            grants.push_back(regions[r] * RowsPerPage + rows[i]);
          end
        end
      end
      default: begin
        int unsigned count;
        count = (order == ORDER_SPARSE) ? $urandom_range(0, 24) : MatchPasses;
        for (int i = 0; i < EventRows; i++) begin
          others.push_back(i);
        end
        others.shuffle();
        while (grants.size() < count && others.size() > 0) begin
          grants.push_back(others.pop_front());
        end
      end
    endcase
  endtask

  // One event on the match schedule: the clear of its page at the window start and its rows
  // from FirstRow on, the last of them in the first cycles of the next window. Admission
  // reads the rows of the event before in order from AdmitRead - SlotCycles, and every region
  // reads that page at random rows, in and out of range, in the other cycles from ReadsFrom, at
  // times at the row index being written.
  task automatic event_run(int unsigned number, order_e order, int unsigned burst_region);
    logic page;
    int unsigned next;

    page = 1'(number);
    plan_event(order, burst_region);
    next = 0;

    @(negedge clk);
    idle_ports();
    clear = 1'b1;
    clear_page = page;
    for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
      int unsigned pick;

      if (cycle > 0) begin
        @(negedge clk);
        idle_ports();
      end

      // one grant pair a cycle
      for (int p = 0; p < GrantsPerCycle; p++) begin
        if (cycle < FirstRow && carry.size() > 0) begin
          drive_write(p, carry[0] / RowsPerPage, carry_page, carry[0] % RowsPerPage,
                      random_seeds());
          void'(carry.pop_front());
        end else if (cycle >= FirstRow && next < grants.size()) begin
          drive_write(p, grants[next] / RowsPerPage, page, grants[next] % RowsPerPage,
                      random_seeds());
          next++;
        end
      end
      if (wr_valid[0] && wr_valid[1] && wr_region[0] == wr_region[1]) begin
        double_writes++;
      end

      // reads of the other page
      if (number > 0 && cycle >= ReadsFrom) begin
        if (cycle >= AdmitRead - SlotCycles && cycle < AdmitRead - SlotCycles + RowsPerPage) begin
          for (int r = 0; r < Regions; r++) begin
            read(r, !page, cycle - (AdmitRead - SlotCycles));
          end
          admission_rows++;
        end else begin
          for (int r = 0; r < Regions; r++) begin
            pick = $urandom_range(0, 9);
            if (pick < 7) begin
              read(r, !page, $urandom_range(0, RowsPerPage - 1));
            end else if (pick < 8) begin
              read(r, !page, $urandom_range(RowsPerPage, 2 ** CandRowW - 1));
            end
          end
          if (wr_valid[0] && wr_page[0] == page && $urandom_range(0, 3) == 0) begin
            read(wr_region[0], !page, 32'(wr_stype[0]) * PassesPerType + 32'(wr_pass[0]));
            same_row_reads++;
          end
        end
      end
    end
    while (next < grants.size()) begin
      carry.push_back(grants[next]);
      next++;
    end
    carry_page = page;
  endtask

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("FAIL watchdog");
    $fatal(1);
  end

  initial begin
    int unsigned seed;
    int unsigned bursts;

    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end
    for (int r = 0; r < Regions; r++) begin
      for (int pg = 0; pg < CandPages; pg++) begin
        for (int i = 0; i < Positions; i++) begin
          ref_valid[r][pg][i] = 1'b0;
          ref_cand[r][pg][i]  = '0;
        end
      end
    end
    idle_ports();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    reset_reads();
    directed();
    two_page_queue();
    worst_burst($urandom_range(0, Regions - 1));

    // one region takes a burst at the end of one event and another at the start of the next,
    // twice in every eight events, and the other events take random orders
    bursts = 0;
    for (int e = 0; e < NumEvents; e++) begin
      order_e      order;
      int unsigned region;
      region = $urandom_range(0, Regions - 1);
      case (e % 8)
        0: order = ORDER_BURST_END;
        1: order = ORDER_BURST_START;
        2: order = ORDER_BURST_END;
        3: order = ORDER_BURST_START;
        default: order = order_e'($urandom_range(0, 4));
      endcase
      if (e % 8 == 1 || e % 8 == 3) begin
        region = bursts;
      end
      if (order == ORDER_BURST_END) begin
        bursts = region;
      end
      event_run(e, order, region);
    end
    while (carry.size() > 0) begin
      @(negedge clk);
      idle_ports();
      for (int p = 0; p < GrantsPerCycle && carry.size() > 0; p++) begin
        drive_write(p, carry[0] / RowsPerPage, carry_page, carry[0] % RowsPerPage, random_seeds());
        void'(carry.pop_front());
      end
    end
    @(negedge clk);
    idle_ports();
    repeat (SlotCycles) @(negedge clk);

    $display("%0d seed types, rows checked %0d, candidates %0d", Types, rows_checked, cands_seen);
    $display("cycles with two rows of one region %0d, reads of a row index being written %0d",
             double_writes, same_row_reads);
    $display("most queued rows %0d of %0d, cycles with a full queue %0d, admission reads %0d",
             queue_most, u_dut.QueueRows, queue_full, admission_rows);
    if (double_writes == 0 || queue_full == 0 || cands_seen == 0 || same_row_reads == 0
        || admission_rows == 0) begin
      fail("a case was not reached");
    end
    $display("PASS cand_buf, %0d seed types", Types);
    $finish;
  end

endmodule
