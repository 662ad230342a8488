module tb_stubmem #(
    parameter int NumMems = gct_pkg::NumMems
);
  import gct_pkg::*;

  localparam int StreamLead = MemReadLatency;
  localparam int MatchOffset = 3;
  localparam int PulseCycles = MatchOffset + StreamLead + MatchStreamCycles + 4;

  // loop bounds are variables so that the simulator compiles the checker loops as loops
  int   num_mems = NumMems;
  int   num_banks = MemBanks;
  int   num_rows = MemRows;
  int   num_pages = MemPages;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut
  mem_wr_t                  wr          [NumMems] [MemBanks];
  logic        [       1:0] wr_page;
  logic                     cnt_valid;
  logic        [CountW-1:0] cnt         [NumMems];
  win_t                     win_seed;
  win_t                     win_match;
  mem_stream_t              seed_stream [NumMems];
  mem_stream_t              match_stream[NumMems];

  gct_stubmem #(
      .NumMems(NumMems)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .wr_i          (wr),
      .wr_page_i     (wr_page),
      .cnt_valid_i   (cnt_valid),
      .cnt_i         (cnt),
      .win_seed_i    (win_seed),
      .win_match_i   (win_match),
      .seed_stream_o (seed_stream),
      .match_stream_o(match_stream)
  );

  int unsigned rng_state = 32'h0BAD_5EED;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  int errors = 0;

  function automatic void fail(string what);
    $display("FAIL %s", what);
    errors++;
    if (errors > 20) $fatal(1, "FAIL too many mismatches");
  endfunction

  task automatic idle_inputs();
    for (int m = 0; m < num_mems; m++) begin
      for (int b = 0; b < num_banks; b++) wr[m][b] = '0;
      cnt[m] = '0;
    end
    wr_page   = '0;
    cnt_valid = 1'b0;
    win_seed  = '0;
    win_match = '0;
  endtask

  // every entry and count of every page to zero
  task automatic clear_all();
    for (int p = 0; p < num_pages; p++) begin
      for (int row = 0; row < num_rows; row++) begin
        @(negedge clk);
        idle_inputs();
        wr_page = 2'(p);
        for (int m = 0; m < num_mems; m++) begin
          for (int b = 0; b < num_banks; b++) wr[m][b] = '{en: 1'b1, row: RowW'(row), data: '0};
        end
        if (row == MemRows - 1) cnt_valid = 1'b1;
      end
    end
    @(negedge clk);
    idle_inputs();
  endtask

  // one entry in one memory, streamed by both copies
  task automatic pulse(int target, int bank, int row, int page, int match_page, stub_t data);
    int count;
    count = row * MemBanks + bank + 1;

    @(negedge clk);
    idle_inputs();
    wr_page = 2'(page);
    wr[target][bank] = '{en: 1'b1, row: RowW'(row), data: data};

    @(negedge clk);
    idle_inputs();
    wr_page = 2'(page);
    cnt_valid = 1'b1;
    cnt[target] = CountW'(count);

    for (int k = 0; k < PulseCycles; k++) begin
      @(negedge clk);
      idle_inputs();
      check(k, target, bank, row, page, match_page, count, data);
      if (k == 0) begin
        win_seed.start = 1'b1;
        win_seed.desc.number = {6'(rnd()), 2'(page)};
      end
      if (k == MatchOffset) begin
        win_match.start = 1'b1;
        win_match.desc.number = {6'(rnd()), 2'(match_page)};
      end
    end

    // put the zero back
    @(negedge clk);
    idle_inputs();
    wr_page = 2'(page);
    wr[target][bank] = '{en: 1'b1, row: RowW'(row), data: '0};
    cnt_valid = 1'b1;
  endtask

  task automatic check_stream(string name, int k, int first, int cycles,
                              mem_stream_t stream[NumMems], int target, int bank, int row,
                              int count, stub_t data);
    int step;
    step = k - first;
    for (int m = 0; m < num_mems; m++) begin
      if (step < 0 || step >= cycles) begin
        if (stream[m].valid)
          fail($sformatf("%s stream of memory %0d valid in cycle %0d", name, m, k));
        continue;
      end
      if (!stream[m].valid || int'(stream[m].row) != step % MemRows) begin
        fail($sformatf(
             "%s stream of memory %0d in cycle %0d: valid %0d row %0d, want row %0d",
             name,
             m,
             k,
             stream[m].valid,
             stream[m].row,
             step % MemRows
             ));
      end
      if (int'(stream[m].count) != ((m == target) ? count : 0)) begin
        fail($sformatf("%s stream of memory %0d: count %0d", name, m, stream[m].count));
      end
      for (int b = 0; b < num_banks; b++) begin
        stub_t want;
        want = (m == target && b == bank && step % MemRows == row) ? data : '0;
        if (stream[m].entry[b] !== want) begin
          fail($sformatf(
               "%s stream of memory %0d bank %0d row %0d in cycle %0d: %h, want %h",
               name,
               m,
               b,
               step % MemRows,
               k,
               stream[m].entry[b],
               want
               ));
        end
      end
    end
  endtask

  task automatic check(int k, int target, int bank, int row, int page, int match_page, int count,
                       stub_t data);
    check_stream("seeding", k, StreamLead, MemRows, seed_stream, target, bank, row, count, data);
    if (match_page == page) begin
      check_stream("matching", k, MatchOffset + StreamLead, MatchStreamCycles, match_stream, target,
                   bank, row, count, data);
    end else begin
      check_stream("matching", k, MatchOffset + StreamLead, MatchStreamCycles, match_stream, -1,
                   bank, row, count, data);
    end
  endtask

  // page counts are control state, so a page that nothing has written since reset streams
  // a count of zero
  task automatic check_counts_after_reset();
    for (int p = 0; p < num_pages; p++) begin
      @(negedge clk);
      idle_inputs();
      win_seed.start = 1'b1;
      win_seed.desc.number = {6'(rnd()), 2'(p)};
      for (int k = 0; k < StreamLead + MemRows; k++) begin
        @(negedge clk);
        idle_inputs();
        for (int m = 0; m < num_mems; m++) begin
          if (seed_stream[m].valid && seed_stream[m].count != '0) begin
            fail($sformatf(
                 "page %0d of memory %0d counts %0d after reset", p, m, seed_stream[m].count));
          end
        end
      end
    end
  endtask

  initial begin
    int pulses;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_counts_after_reset();
    clear_all();

    pulses = 0;
    for (int m = 0; m < num_mems; m++) begin
      int repeats;
      repeats = (NumMems <= 2) ? 8 : 2;
      for (int i = 0; i < repeats; i++) begin
        int bank;
        int row;
        int page;
        stub_t data;
        bank = (m + i) % MemBanks;
        row = (3 * m + 5 * i) % MemRows;
        page = (m + 3 * i) % MemPages;
        data = {rnd(), rnd()};
        data[0] = 1'b1;
        pulse(m, bank, row, page, (i % 2) ? (page + 1) % MemPages : page, data);
        pulses++;
      end
    end
    if (errors != 0) $fatal(1, "FAIL %0d mismatches", errors);
    $display("PASS stubmem at %0d memories: %0d pulses", NumMems, pulses);
    $finish;
  end

  initial begin
    repeat (NumMems * 8 * (PulseCycles + 8) + 1000) @(posedge clk);
    $fatal(1, "FAIL watchdog");
  end

endmodule
