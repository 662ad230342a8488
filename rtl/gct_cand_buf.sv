`include "gct_assert.svh"

module gct_cand_buf
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the buffers are built at reduced sizes from the same parameters
    parameter int unsigned NumRegions = 8,
    // verilator lint_on VARHIDDEN
    parameter int unsigned NumTypes = NumSeedTypes,
    parameter type cand_rec_t = cand_t,
    localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic clear_i,
    input logic clear_page_i,

    // pass writes
    input logic                     wr_valid_i [GrantsPerCycle],
    input logic  [     RegionW-1:0] wr_region_i[GrantsPerCycle],
    input logic                     wr_page_i  [GrantsPerCycle],
    input logic  [       TypeW-1:0] wr_stype_i [GrantsPerCycle],
    input logic  [       PassW-1:0] wr_pass_i  [GrantsPerCycle],
    input logic  [SeedsPerPass-1:0] wr_seeds_i [GrantsPerCycle],
    input cand_rec_t [SeedsPerPass-1:0] wr_cand_i [GrantsPerCycle],

    // row reads
    input  cand_rd_t  rd_i     [NumRegions],
    output cand_rec_t [SeedsPerPass-1:0] rd_data_o[NumRegions]
);

  localparam int unsigned PassBitW = $clog2(SeedsPerPass);
  localparam int unsigned PassesPerType = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned RowsPerEvent = NumTypes * PassesPerType;
  localparam int unsigned Rows = CandPages * RowsPerEvent;
  localparam int unsigned RowAddrW = $clog2(Rows);
  localparam int unsigned RowIdxW = $clog2(RowsPerEvent);

  // A region writes one row per cycle into each of its banks, and the second row of a cycle with
  // two rows for one bank waits in a queue shared by all regions. A region takes at most one
  // queued row a cycle, and it writes it unless that row's bank takes a new row. The queue grows
  // only in a cycle with two rows for one bank while it holds rows of that bank alone, and the
  // rows of one event that wait for a bank are never more than half of them. Up to eight seed
  // types they drain in the IdleCycles of a slot without rows, so one bank holds both pages.
  // From nine seed types on every page has a bank of its own, because a burst of the next event
  // would otherwise hold them back past the admission read. A region then takes the rows of the
  // earlier event first, so that page drains one row a cycle from its last row on.
  localparam int unsigned IdleCycles = SlotCycles - MatchPasses / GrantsPerCycle;
  localparam int unsigned QueueRows = RowsPerEvent / 2;
  localparam int unsigned SlotW = $clog2(QueueRows);
  localparam int unsigned Banks = (QueueRows > IdleCycles) ? CandPages : 1;
  localparam int unsigned BankRows = Rows / Banks;
  localparam int unsigned BankAddrW = $clog2(BankRows);

  // 32x46 register files where the rows fill half of them, 64x64 above
  localparam int unsigned MacroDepth = (BankRows <= 32) ? 32 : 64;
  localparam int unsigned MacroWidth = (BankRows <= 32) ? 46 : 64;

  // the displaced record keeps d0, the lowest field of its helix
  localparam bit Wide = $bits(cand_rec_t) == $bits(cand5_t);
  localparam int unsigned ParBits = Wide ? $bits(helix5_t) : $bits(helix_t);

  typedef struct packed {
    logic [ParBits-1:0]    par;
    logic [NumLayers-1:0]  hit;
    stub_t [NumLayers-1:0] stub;
  } cand_data_t;

  typedef cand_data_t [SeedsPerPass-1:0] data_row_t;
  localparam int unsigned DataW = $bits(data_row_t);

  function automatic logic [RowAddrW-1:0] row_of(logic page, logic [TypeW-1:0] stype,
                                                 logic [PassW-1:0] pass);
    return RowAddrW'((32'(page) * NumTypes + 32'(stype)) * PassesPerType + 32'(pass));
  endfunction

  // a bank of its own per page takes the row index within the page as its address
  function automatic logic [BankAddrW-1:0] bank_addr_of(logic page, logic [TypeW-1:0] stype,
                                                        logic [PassW-1:0] pass);
    if (Banks == 1) begin
      return BankAddrW'(row_of(page, stype, pass));
    end
    return BankAddrW'(32'(stype) * PassesPerType + 32'(pass));
  endfunction

  function automatic int unsigned bank_of(logic page);
    return (Banks == 1) ? 0 : 32'(page);
  endfunction

  // rows, banks and bank addresses of the write ports
  data_row_t                 wr_row [GrantsPerCycle];
  logic      [BankAddrW-1:0] wr_addr[GrantsPerCycle];
  logic      [  RowIdxW-1:0] wr_idx [GrantsPerCycle];
  logic                      wr_here[GrantsPerCycle] [NumRegions];
  logic                      wr_bank[GrantsPerCycle] [NumRegions] [Banks];

  cand5_t [SeedsPerPass-1:0] wr_wide[GrantsPerCycle];

  for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_port
    for (genvar k = 0; k < SeedsPerPass; k++) begin : g_seed
      if (Wide) begin : g_wide
        assign wr_wide[p][k] = wr_cand_i[p][k];
      end else begin : g_narrow
        cand_t narrow;

        assign narrow        = wr_cand_i[p][k];
        assign wr_wide[p][k] = cand5_of(narrow);
      end

      assign wr_row[p][k].par  = ParBits'(wr_wide[p][k].par >> ($bits(helix5_t) - ParBits));
      assign wr_row[p][k].hit  = wr_wide[p][k].hit;
      assign wr_row[p][k].stub = wr_wide[p][k].stub;
    end

    assign wr_addr[p] = bank_addr_of(wr_page_i[p], wr_stype_i[p], wr_pass_i[p]);
    assign wr_idx[p]  = RowIdxW'(32'(wr_stype_i[p]) * PassesPerType + 32'(wr_pass_i[p]));

    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      assign wr_here[p][r] = wr_valid_i[p] && wr_region_i[p] == RegionW'(r);
      for (genvar b = 0; b < Banks; b++) begin : g_bank
        assign wr_bank[p][r][b] = wr_here[p][r] && bank_of(wr_page_i[p]) == b;
      end
    end
  end

  // queue
  logic                                     push;
  logic      [QueueRows-1:0]                used_q;
  logic      [QueueRows-1:0][  RegionW-1:0] slot_region_q;
  logic      [QueueRows-1:0]                slot_page_q;
  logic      [QueueRows-1:0][BankAddrW-1:0] slot_addr_q;
  data_row_t                                slot_row_q    [QueueRows];
  logic      [QueueRows-1:0]                drained;
  logic      [QueueRows-1:0]                free_now;
  logic      [    SlotW-1:0]                alloc;
  logic                                     alloc_found;

  // both rows of a cycle come from one grant pair and so from one page
  assign push = wr_valid_i[0] && wr_valid_i[1] && wr_region_i[0] == wr_region_i[1];

  // page of the event whose rows are arriving, whose queued rows wait for those of the event before
  logic new_page;

  if (Banks == 1) begin : g_one_bank_order
    assign new_page = 1'b0;
  end else begin : g_page_order
    logic new_page_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        new_page_q <= 1'b0;
      end else if (clear_i) begin
        new_page_q <= clear_page_i;
      end
    end

    assign new_page = new_page_q;
  end

  // queued rows of each region, those of the earlier page first
  logic [QueueRows-1:0] region_slots[NumRegions];
  logic [QueueRows-1:0] early_slots [NumRegions];
  logic [QueueRows-1:0] pick_slots  [NumRegions];

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < QueueRows; s++) begin
        region_slots[r][s] = used_q[s] && slot_region_q[s] == RegionW'(r);
        early_slots[r][s]  = region_slots[r][s] && slot_page_q[s] != new_page;
      end
      pick_slots[r] = (Banks > 1 && |early_slots[r]) ? early_slots[r] : region_slots[r];
    end
  end

  // each region takes its lowest such row, written when its bank has no new row
  logic [NumRegions-1:0] queued;
  logic [     SlotW-1:0] pick     [NumRegions];
  logic                  pick_bank[NumRegions] [Banks];
  logic [NumRegions-1:0] drain;

  always_comb begin
    drained = '0;
    for (int r = 0; r < NumRegions; r++) begin
      queued[r] = |region_slots[r];
      pick[r]   = '0;
      for (int s = QueueRows - 1; s >= 0; s--) begin
        if (pick_slots[r][s]) begin
          pick[r] = SlotW'(s);
        end
      end
      drain[r] = queued[r];
      for (int b = 0; b < Banks; b++) begin
        pick_bank[r][b] = bank_of(slot_page_q[pick[r]]) == b;
        if (pick_bank[r][b] && (wr_bank[0][r][b] || wr_bank[1][r][b])) begin
          drain[r] = 1'b0;
        end
      end
      if (drain[r]) begin
        drained[pick[r]] = 1'b1;
      end
    end
  end

  // a slot drained in this cycle can take the new row
  always_comb begin
    free_now    = ~used_q | drained;
    alloc       = '0;
    alloc_found = 1'b0;
    for (int s = QueueRows - 1; s >= 0; s--) begin
      if (free_now[s]) begin
        alloc       = SlotW'(s);
        alloc_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      for (int s = 0; s < QueueRows; s++) begin
        used_q[s] <= (used_q[s] && !drained[s]) || (push && alloc == SlotW'(s));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_region_q[alloc] <= wr_region_i[1];
      slot_page_q[alloc]   <= wr_page_i[1];
      slot_addr_q[alloc]   <= wr_addr[1];
      slot_row_q[alloc]    <= wr_row[1];
    end
  end

  // regions
  logic [CandPages-1:0][RowsPerEvent-1:0][SeedsPerPass-1:0] valid_q[NumRegions];

  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    logic                      rd_in_range;
    logic      [  RowIdxW-1:0] rd_idx;
    logic      [BankAddrW-1:0] rd_addr;
    data_row_t                 bank_row    [Banks];
    data_row_t                 rd_row;
    logic                      queued_page;
    logic      [BankAddrW-1:0] queued_addr;
    data_row_t                 queued_row;

    assign queued_page = slot_page_q[pick[r]];
    assign queued_addr = slot_addr_q[pick[r]];
    assign queued_row = slot_row_q[pick[r]];

    assign rd_in_range = 32'(rd_i[r].row) < RowsPerEvent;
    assign rd_idx = rd_in_range ? RowIdxW'(rd_i[r].row) : '0;
    assign rd_addr = bank_addr_of(rd_i[r].page, rd_i[r].row[PassW+:TypeW], rd_i[r].row[PassW-1:0]);

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      // write, a new row first and else a queued one
      logic                      we;
      logic                      wpage;
      logic      [BankAddrW-1:0] waddr;
      data_row_t                 wdata;

      always_comb begin
        we    = 1'b1;
        wpage = queued_page;
        waddr = queued_addr;
        wdata = queued_row;
        if (wr_bank[0][r][b]) begin
          wpage = wr_page_i[0];
          waddr = wr_addr[0];
          wdata = wr_row[0];
        end else if (wr_bank[1][r][b]) begin
          wpage = wr_page_i[1];
          waddr = wr_addr[1];
          wdata = wr_row[1];
        end else begin
          we = drain[r] && pick_bank[r][b];
        end
      end

      // read, two cycles
      gct_ram_1r1w #(
          .Width     (DataW),
          .Depth     (BankRows),
          .MacroDepth(MacroDepth),
          .MacroWidth(MacroWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (we),
          .waddr_i(waddr),
          .wdata_i(wdata),
          .re_i   (rd_i[r].valid && rd_in_range && bank_of(rd_i[r].page) == b),
          .raddr_i(rd_addr),
          .rdata_o(bank_row[b])
      );

      `GCT_ASSERT(no_write_to_read_page, we && rd_i[r].valid |-> wpage != rd_i[r].page)
      `GCT_ASSERT(write_in_own_bank, we |-> bank_of(wpage) == b)
    end

    if (Banks == 1) begin : g_one_bank
      assign rd_row = bank_row[0];
    end else begin : g_page_banks
      logic rd_bank_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_bank_q <= 1'b0;
        end else if (rd_i[r].valid && rd_in_range) begin
          rd_bank_q <= rd_i[r].page;
        end
      end

      assign rd_row = bank_row[rd_bank_q];
    end

    // valid bits, set as the rows arrive and cleared for the page at the window start
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[r] <= '0;
      end else begin
        if (clear_i) begin
          valid_q[r][clear_page_i] <= '0;
        end
        for (int p = 0; p < GrantsPerCycle; p++) begin
          if (wr_here[p][r]) begin
            for (int k = 0; k < SeedsPerPass; k++) begin
              if (wr_seeds_i[p][k]) begin
                valid_q[r][wr_page_i[p]][wr_idx[p]][k] <= wr_wide[p][k].valid;
              end
            end
          end
        end
      end
    end

    logic [SeedsPerPass-1:0] rd_seeds_q;
    logic [    CandRowW-1:0] rd_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_seeds_q <= '0;
        rd_row_q   <= '0;
      end else begin
        rd_seeds_q <= (rd_i[r].valid && rd_in_range) ? valid_q[r][rd_i[r].page][rd_idx] : '0;
        rd_row_q   <= rd_i[r].row;
      end
    end

    cand5_row_t rd_word;
    cand_rec_t [SeedsPerPass-1:0] rd_rec;
    cand_rec_t [SeedsPerPass-1:0] rd_data_q;

    // the row is built here and registered whole, because Verilator 5.052 with line coverage
    // drops the type field when the register takes its fields one by one (the test case
    // of the fault is verilator_wide_field)
    always_comb begin
      for (int k = 0; k < SeedsPerPass; k++) begin
        rd_word[k] = '0;
        if (rd_seeds_q[k]) begin
          rd_word[k].valid      = 1'b1;
          rd_word[k].cid.region = RegionW'(r);
          rd_word[k].cid.stype  = rd_row_q[PassW+:TypeW];
          rd_word[k].cid.index  = {rd_row_q[PassW-1:0], PassBitW'(k)};
          rd_word[k].par        = $bits(helix5_t)'(rd_row[k].par) << ($bits(helix5_t) - ParBits);
          rd_word[k].hit        = rd_row[k].hit;
          rd_word[k].stub       = rd_row[k].stub;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_data_q <= '0;
      end else begin
        rd_data_q <= rd_rec;
      end
    end

    // registered in the record of the build
    for (genvar k = 0; k < SeedsPerPass; k++) begin : g_rec
      if (Wide) begin : g_wide
        assign rd_rec[k] = rd_word[k];
      end else begin : g_narrow
        assign rd_rec[k] = cand_of(rd_word[k]);
      end
    end

    assign rd_data_o[r] = rd_data_q;

    // a page is written by one event and read by admission of an earlier one, and its queued
    // rows are written before admission reads it
    logic queued_read_page;

    always_comb begin
      queued_read_page = 1'b0;
      for (int s = 0; s < QueueRows; s++) begin
        if (region_slots[r][s] && slot_page_q[s] == rd_i[r].page) begin
          queued_read_page = 1'b1;
        end
      end
    end

    `GCT_ASSERT(no_read_of_queued_page, rd_i[r].valid |-> !queued_read_page)
    `GCT_ASSERT(no_clear_of_read_page, clear_i && rd_i[r].valid |-> clear_page_i != rd_i[r].page)
    `GCT_ASSERT(read_row_in_range, rd_i[r].valid && rd_in_range |-> 32'(rd_addr) < BankRows)
  end

  // checks of the write ports and the queue
  for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_check
    `GCT_ASSERT(no_write_to_cleared_page, wr_valid_i[p] && clear_i |-> wr_page_i[p] != clear_page_i)
    `GCT_ASSERT(write_known_region, wr_valid_i[p] |-> 32'(wr_region_i[p]) < NumRegions)
    `GCT_ASSERT(write_known_type, wr_valid_i[p] |-> 32'(wr_stype_i[p]) < NumTypes)
    `GCT_ASSERT(write_row_in_range, wr_valid_i[p] |-> 32'(wr_addr[p]) < BankRows)
  end

  for (genvar s = 0; s < QueueRows; s++) begin : g_check_slot
    `GCT_ASSERT(queued_page_not_cleared, used_q[s] && clear_i |-> slot_page_q[s] != clear_page_i)
    for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_port
      `GCT_ASSERT(queued_row_not_rewritten,
                  used_q[s] && wr_valid_i[p] && wr_region_i[p] == slot_region_q[s]
                  && wr_page_i[p] == slot_page_q[s] |-> wr_addr[p] != slot_addr_q[s])
    end
  end

  `GCT_ASSERT(writes_on_two_rows, push |-> wr_addr[0] != wr_addr[1])
  `GCT_ASSERT(writes_of_one_page, push |-> wr_page_i[0] == wr_page_i[1])
  `GCT_ASSERT(queue_has_room, push |-> alloc_found)
  `GCT_COVER(queue_full, &used_q)
  `GCT_COVER(push_into_drained_slot, push && drained[alloc])
  `GCT_ASSERT_INIT(two_write_ports, GrantsPerCycle == 2)
  `GCT_ASSERT_INIT(types_fit_row, NumTypes <= 2 ** TypeW && RowsPerEvent <= 2 ** CandRowW)
  `GCT_ASSERT_INIT(row_holds_pass,
                   CandRowW == TypeW + PassW && SeedsPerEngine == 2 ** (PassW + PassBitW))
  `GCT_ASSERT_INIT(banks_hold_pages, Banks == 1 || Banks == CandPages)

endmodule
