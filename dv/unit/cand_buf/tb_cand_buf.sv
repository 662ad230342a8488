module tb_cand_buf;
  import gct_pkg::*;

  localparam int unsigned Regions = 8;
  localparam int unsigned Types = 2;
  localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass);
  localparam int unsigned PassesPerType = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned Positions = Types * SeedsPerEngine;
  localparam int unsigned RowsPerPage = Types * PassesPerType;
  localparam int unsigned EventRows = Regions * RowsPerPage;
  localparam int unsigned NumEvents = 300;
  localparam int unsigned EventCycles = 72;
  localparam int unsigned LastWrite = EventCycles - 8;
  localparam int unsigned Watchdog = (NumEvents + 4) * (EventCycles + 8) + 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  logic                        clear;
  logic                        clear_page;
  logic                        wr_valid   [GrantsPerCycle];
  logic     [     RegionW-1:0] wr_region  [GrantsPerCycle];
  logic                        wr_page    [GrantsPerCycle];
  logic     [       TypeW-1:0] wr_stype   [GrantsPerCycle];
  logic     [       PassW-1:0] wr_pass    [GrantsPerCycle];
  logic     [SeedsPerPass-1:0] wr_seeds   [GrantsPerCycle];
  cand_t    [SeedsPerPass-1:0] wr_cand    [GrantsPerCycle];
  cand_rd_t                    rd         [       Regions];
  cand_t                       rd_data    [       Regions];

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

  function automatic cand_t expected(int unsigned region, cand_rd_t read);
    cand_t want;
    int unsigned pos;
    want = '0;
    pos  = 32'(read.pos);
    if (read.valid && pos < Positions && ref_valid[region][read.page][pos]) begin
      want            = ref_cand[region][read.page][pos];
      want.valid      = 1'b1;
      want.cid.region = RegionW'(region);
      want.cid.stype  = TypeW'(pos / SeedsPerEngine);
      want.cid.index  = SeedIdxW'(pos % SeedsPerEngine);
    end
    return want;
  endfunction

  cand_t want_q[2][Regions];
  logic check_q[2] = '{1'b0, 1'b0};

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
  int unsigned reads_checked = 0;
  int unsigned cands_seen = 0;
  int unsigned double_writes = 0;
  int unsigned same_row_reads = 0;
  int unsigned queue_full = 0;

  task automatic fail(input string what);
    $display("FAIL %s", what);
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
    if (check_q[1]) begin
      for (int r = 0; r < Regions; r++) begin
        if (rd_data[r] != want_q[1][r]) begin
          $display("expected %s", cand_text(want_q[1][r]));
          $display("seen     %s", cand_text(rd_data[r]));
          fail($sformatf("read data of region %0d", r));
        end
        reads_checked++;
        cands_seen += 32'(want_q[1][r].valid);
      end
    end
    queue_full += 32'(&u_dut.used_q);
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
                             logic [3:0] seeds);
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

  function automatic logic [3:0] random_seeds();
    return ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hf;
  endfunction

  task automatic read(int unsigned region, int unsigned row, int unsigned seed);
    rd[region] = '{valid: 1'b1, page: 1'b0, pos: PosW'(row * SeedsPerPass + seed)};
  endtask

  // every position of both pages reads empty between reset and the first clear
  task automatic reset_reads();
    for (int pg = 0; pg < CandPages; pg++) begin
      for (int i = 0; i < Positions; i++) begin
        @(negedge clk);
        for (int r = 0; r < Regions; r++) begin
          rd[r] = '{valid: 1'b1, page: 1'(pg), pos: PosW'((i + r) % Positions)};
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
    drive_write(0, 2, 1'b0, 1, 4'hf);
    drive_write(1, 2, 1'b0, 2, 4'hf);
    @(negedge clk);
    idle_ports();
    drive_write(0, 2, 1'b0, PassesPerType - 1, 4'hf);
    drive_write(1, 2, 1'b0, PassesPerType, 4'hf);
    @(negedge clk);
    idle_ports();
    drive_write(0, 6, 1'b0, 0, 4'hf);
    drive_write(1, 6, 1'b0, RowsPerPage - 1, 4'hf);
    double_writes += 3;
    @(negedge clk);
    idle_ports();
    @(negedge clk);
    read(2, 1, 2);
    read(6, 0, 1);
    @(negedge clk);
    read(2, 2, 3);
    read(6, RowsPerPage - 1, 3);
    @(negedge clk);
    idle_ports();
    read(2, PassesPerType - 1, 0);
    @(negedge clk);
    read(2, PassesPerType, 1);
    @(negedge clk);
    idle_ports();
    repeat (3) @(negedge clk);
  endtask

  // Rows of both pages wait for one region at once. The page 0 row holds the lowest slot and
  // is written first, so page 0 can be read while the page 1 row still waits.
  task automatic two_page_queue();
    clear_both_pages();
    drive_write(0, 3, 1'b0, 0, 4'hf);
    drive_write(1, 3, 1'b0, 1, 4'hf);
    @(negedge clk);
    idle_ports();
    drive_write(0, 3, 1'b1, 0, 4'hf);
    drive_write(1, 3, 1'b1, 1, 4'hf);
    double_writes += 2;
    @(negedge clk);
    idle_ports();
    @(negedge clk);
    read(3, 1, 0);
    @(negedge clk);
    read(3, 1, 3);
    @(negedge clk);
    idle_ports();
    rd[3] = '{valid: 1'b1, page: 1'b1, pos: PosW'(SeedsPerPass + 2)};
    @(negedge clk);
    idle_ports();
    repeat (3) @(negedge clk);
  endtask

  // Each event clears its page and writes the rows of every region once, zero, one or two a
  // cycle, in random order or grouped by region so that one region takes two rows in many
  // cycles in a row. Every region reads the other page at random positions meanwhile, in and
  // out of range, at times on the row being written in this page.
  task automatic event_run(int unsigned number);
    logic page;
    int unsigned order[EventRows];
    int unsigned regions[Regions];
    int unsigned rows[RowsPerPage];
    int unsigned next;

    page = 1'(number);
    if ($urandom_range(0, 1) == 0) begin
      for (int i = 0; i < EventRows; i++) begin
        order[i] = i;
      end
      order.shuffle();
    end else begin
      for (int r = 0; r < Regions; r++) begin
        regions[r] = r;
      end
      regions.shuffle();
      for (int r = 0; r < Regions; r++) begin
        for (int i = 0; i < RowsPerPage; i++) begin
          rows[i] = i;
        end
        rows.shuffle();
        for (int i = 0; i < RowsPerPage; i++) begin
          order[r*RowsPerPage+i] = regions[r] * RowsPerPage + rows[i];
        end
      end
    end
    next = 0;

    @(negedge clk);
    idle_ports();
    clear = 1'b1;
    clear_page = page;
    for (int unsigned cycle = 0; cycle < EventCycles; cycle++) begin
      int unsigned writes;
      int unsigned pick;

      if (cycle > 0) begin
        @(negedge clk);
        idle_ports();
      end

      // writes, from the cycle after the clear
      writes = 0;
      if (cycle > 0 && cycle < LastWrite && next < EventRows) begin
        pick   = $urandom_range(0, 19);
        writes = (pick < 13) ? 2 : (pick < 18) ? 1 : 0;
        if (writes > EventRows - next) begin
          writes = EventRows - next;
        end
      end
      if (writes == 2) begin
        drive_write(0, order[next] / RowsPerPage, page, order[next] % RowsPerPage, random_seeds());
        drive_write(1, order[next+1] / RowsPerPage, page, order[next+1] % RowsPerPage,
                    random_seeds());
        double_writes += 32'(wr_region[0] == wr_region[1]);
      end else if (writes == 1) begin
        drive_write($urandom_range(0, GrantsPerCycle - 1), order[next] / RowsPerPage, page,
                    order[next] % RowsPerPage, random_seeds());
      end
      next += writes;

      // reads of the other page
      for (int r = 0; r < Regions; r++) begin
        pick = $urandom_range(0, 9);
        if (pick < 7) begin
          rd[r] = '{valid: 1'b1, page: !page, pos: PosW'($urandom_range(0, Positions - 1))};
        end else if (pick < 8) begin
          rd[r] = '{
              valid: 1'b1,
              page: !page,
              pos: PosW'($urandom_range(Positions, 2 ** PosW - 1))
          };
        end
      end
      if (writes > 0 && wr_valid[0] && $urandom_range(0, 3) == 0) begin
        rd[wr_region[0]] = '{
            valid: 1'b1,
            page: !page,
            pos:
            PosW
            '(
            32'(
            wr_stype[0]
            ) *
            SeedsPerEngine
            + 32'(
            wr_pass[0]
            ) *
            SeedsPerPass
            + $urandom_range(
                0, SeedsPerPass - 1
            )
            )
        };
        same_row_reads++;
      end
    end
    @(negedge clk);
    idle_ports();
  endtask

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("FAIL watchdog");
    $fatal(1);
  end

  initial begin
    int unsigned seed;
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
    for (int e = 0; e < NumEvents; e++) begin
      event_run(e);
    end
    repeat (4) @(negedge clk);

    $display("reads checked %0d, candidates %0d, cycles with two rows of one region %0d",
             reads_checked, cands_seen, double_writes);
    $display("cycles with a full queue %0d, reads of a row index being written %0d", queue_full,
             same_row_reads);
    if (double_writes == 0 || queue_full == 0 || cands_seen == 0 || same_row_reads == 0) begin
      fail("a case was not reached");
    end
    $display("PASS cand_buf");
    $finish;
  end

endmodule
