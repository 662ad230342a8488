`include "gct_assert.svh"

module gct_router_mem
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // reduced sizes for unit tests override the package value
    parameter int unsigned NumLinks = gct_pkg::NumLinks
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // region of this memory, requests of one arrival cycle, their home flags and edge bands
    input logic [ RegionW-1:0] region_i,
    input logic [NumLinks-1:0] req_i,
    input logic [NumLinks-1:0] primary_i,
    input logic [NumLinks-1:0] upper_i,

    // pipeline position of the count and write stages
    input logic count_valid_i,
    input logic count_first_i,
    input logic write_valid_i,
    input logic write_first_i,
    input logic write_last_i,

    // stub copies for the write stage, phi holding the secondary copy
    input stub_t                             copy_i[NumLinks],
    input logic  [NumLinks-1:0][RegionW-1:0] home_i,

    output mem_wr_t              wr_o          [MemBanks],
    output logic    [CountW-1:0] count_o,
    output logic    [TruncW-1:0] port_trunc_o,
    output logic    [TruncW-1:0] budget_trunc_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (NumLinks + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupCountW = $clog2(GroupSize + 1);
  localparam int unsigned RankW = $clog2(PortLimit + 1);
  localparam int unsigned ReqCountW = $clog2(NumLinks + 1);
  localparam int unsigned BandCountW = $clog2(BandLimit + 1);
  localparam int unsigned BankW = $clog2(MemBanks);
  localparam int unsigned SlotW = $clog2(MemRows) + 1;
  localparam int unsigned PickW = (NumLinks > 1) ? $clog2(NumLinks) : 1;

  // classes in rank order
  localparam int unsigned NumClasses = 3;
  localparam int unsigned ClassPrimary = 0;
  localparam int unsigned ClassLower = 1;
  localparam int unsigned ClassUpper = 2;

  function automatic logic [RankW-1:0] sat_rank(input logic [ReqCountW:0] value);
    return (32'(value) > PortLimit) ? RankW'(PortLimit) : RankW'(value);
  endfunction

  function automatic logic [RankW-1:0] min_rank(input logic [RankW-1:0] a,
                                                input logic [RankW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // rank stage 1: prefix counts of every class inside groups of eight links
  logic [NumClasses-1:0][NumLinks-1:0] member_d, member_q;
  logic [NumLinks-1:0][RankW-1:0] local_rank_d, local_rank_q;
  logic [NumGroups-1:0][NumClasses-1:0][GroupCountW-1:0] group_count_d, group_count_q;

  assign member_d[ClassPrimary] = req_i & primary_i;
  assign member_d[ClassLower]   = req_i & ~primary_i & ~upper_i;
  assign member_d[ClassUpper]   = req_i & ~primary_i & upper_i;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      logic [NumClasses-1:0][GroupCountW-1:0] running;
      running = '0;
      for (int i = g * GroupSize; i < (g + 1) * GroupSize && i < NumLinks; i++) begin
        local_rank_d[i] = '0;
        for (int c = 0; c < NumClasses; c++) begin
          if (member_d[c][i]) begin
            local_rank_d[i] = sat_rank((ReqCountW + 1)'(running[c]));
          end
          running[c] = running[c] + GroupCountW'(member_d[c][i]);
        end
      end
      group_count_d[g] = running;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q      <= '0;
      local_rank_q  <= '0;
      group_count_q <= '0;
    end else begin
      member_q      <= member_d;
      local_rank_q  <= local_rank_d;
      group_count_q <= group_count_d;
    end
  end

  // rank stage 2: class totals, port shares and the one-hot vectors of the taken positions
  logic [NumClasses-1:0][ReqCountW-1:0] class_total;
  logic [NumClasses-1:0][RankW-1:0] share;
  logic [NumClasses-1:0][RankW-1:0] base;
  logic [RankW-1:0] free_ports;
  logic [ReqCountW-1:0] total;
  logic [PortLimit-1:0][NumLinks-1:0] ranked_d, ranked_q;
  logic [NumClasses-1:0][RankW-1:0] taken_d, taken_q;
  logic [RankW-1:0] taken_total_d, taken_total_q;
  logic [ReqCountW-1:0] port_refused_d, port_refused_q;
  logic [ReqCountW-1:0] total_q;

  always_comb begin
    class_total = '0;
    for (int g = 0; g < NumGroups; g++) begin
      for (int c = 0; c < NumClasses; c++) begin
        class_total[c] = class_total[c] + ReqCountW'(group_count_q[g][c]);
      end
    end
    total = class_total[ClassPrimary] + class_total[ClassLower] + class_total[ClassUpper];
  end

  // the lower band takes the odd port left by the primary copies
  always_comb begin
    taken_d[ClassPrimary] = sat_rank((ReqCountW + 1)'(class_total[ClassPrimary]));
    free_ports            = RankW'(PortLimit) - taken_d[ClassPrimary];
    share[ClassPrimary]   = RankW'(PortLimit);
    share[ClassLower]     = (free_ports + RankW'(1)) >> 1;
    share[ClassUpper]     = free_ports >> 1;
    for (int c = ClassLower; c < NumClasses; c++) begin
      taken_d[c] = (class_total[c] < ReqCountW'(share[c])) ? RankW'(class_total[c]) : share[c];
    end
    base[ClassPrimary] = '0;
    base[ClassLower]   = taken_d[ClassPrimary];
    base[ClassUpper]   = taken_d[ClassPrimary] + taken_d[ClassLower];
  end

  always_comb begin
    logic [NumClasses-1:0][ReqCountW-1:0] offset;
    offset   = '0;
    ranked_d = '0;
    for (int g = 0; g < NumGroups; g++) begin
      for (int i = g * GroupSize; i < (g + 1) * GroupSize && i < NumLinks; i++) begin
        logic [ReqCountW-1:0] link_offset;
        logic [RankW-1:0] link_share;
        logic [RankW-1:0] link_base;
        logic [RankW-1:0] rank;
        logic [RankW-1:0] position;
        link_offset = '0;
        link_share  = '0;
        link_base   = '0;
        for (int c = 0; c < NumClasses; c++) begin
          if (member_q[c][i]) begin
            link_offset = offset[c];
            link_share  = share[c];
            link_base   = base[c];
          end
        end
        rank = sat_rank((ReqCountW + 1)'(link_offset) + (ReqCountW + 1)'(local_rank_q[i]));
        position = link_base + rank;
        for (int t = 0; t < PortLimit; t++) begin
          ranked_d[t][i] = rank < link_share && 32'(position) == t;
        end
      end
      for (int c = 0; c < NumClasses; c++) begin
        offset[c] = offset[c] + ReqCountW'(group_count_q[g][c]);
      end
    end
  end

  assign taken_total_d  = taken_d[ClassPrimary] + taken_d[ClassLower] + taken_d[ClassUpper];
  assign port_refused_d = total - ReqCountW'(taken_total_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranked_q       <= '0;
      taken_q        <= '0;
      taken_total_q  <= '0;
      port_refused_q <= '0;
      total_q        <= '0;
    end else begin
      ranked_q       <= ranked_d;
      taken_q        <= taken_d;
      taken_total_q  <= taken_total_d;
      port_refused_q <= port_refused_d;
      total_q        <= total;
    end
  end

  // count stage: running address, band counts, bank rotation and the budget
  // Bank b takes stored copy (b - count) mod 4. When the lower band reaches its limit inside a
  // cycle, the upper-band copies behind it can still be stored, and their banks skip the refused
  // lower-band positions.
  logic [CountW-1:0] count_base;
  logic [BandCountW-1:0] lower_base;
  logic [BandCountW-1:0] upper_base;
  logic [CountW-1:0] room_full;
  logic [RankW-1:0] room;
  logic [BandCountW-1:0] lower_room;
  logic [BandCountW-1:0] upper_room;
  logic [RankW-1:0] primary_stored;
  logic [RankW-1:0] lower_stored;
  logic [RankW-1:0] upper_stored;
  logic [RankW-1:0] stored;
  logic [RankW-1:0] lower_skip;
  logic [CountW-1:0] count_d, count_q;
  logic [BandCountW-1:0] lower_d, lower_q;
  logic [BandCountW-1:0] upper_d, upper_q;
  logic [RankW-1:0] budget_refused_d, budget_refused_q;
  logic [PortLimit-1:0][PickW-1:0] rank_link;
  logic [MemBanks-1:0][PickW-1:0] pick_d, pick_q;
  logic [MemBanks-1:0] enable_d, enable_q;
  logic [MemBanks-1:0][RowW-1:0] row_d, row_q;
  logic [ReqCountW-1:0] port_refused_c_q;
  logic [CountW-1:0] count_c_q;

  assign count_base = count_first_i ? '0 : count_q;
  assign lower_base = count_first_i ? '0 : lower_q;
  assign upper_base = count_first_i ? '0 : upper_q;

  always_comb begin
    for (int t = 0; t < PortLimit; t++) begin
      rank_link[t] = '0;
      for (int l = 0; l < NumLinks; l++) begin
        rank_link[t] = rank_link[t] | (ranked_q[t][l] ? PickW'(l) : '0);
      end
    end
  end

  // The limits are applied to the registered counts, and the first cycle of an event, which
  // stores every taken copy, is selected last. This keeps count_first_i off the budget chain.
  always_comb begin
    room_full      = CountW'(MemDepth) - count_q;
    room           = (room_full < CountW'(PortLimit)) ? RankW'(room_full) : RankW'(PortLimit);
    lower_room     = BandCountW'(BandLimit) - lower_q;
    upper_room     = BandCountW'(BandLimit) - upper_q;

    primary_stored = min_rank(taken_q[ClassPrimary], room);
    room           = room - primary_stored;
    lower_stored   = min_rank(taken_q[ClassLower], room);
    if (32'(lower_room) < 32'(lower_stored)) begin
      lower_stored = RankW'(lower_room);
    end
    room         = room - lower_stored;
    upper_stored = min_rank(taken_q[ClassUpper], room);
    if (32'(upper_room) < 32'(upper_stored)) begin
      upper_stored = RankW'(upper_room);
    end

    if (count_first_i) begin
      primary_stored = taken_q[ClassPrimary];
      lower_stored   = taken_q[ClassLower];
      upper_stored   = taken_q[ClassUpper];
    end
    stored     = primary_stored + lower_stored + upper_stored;
    lower_skip = taken_q[ClassLower] - lower_stored;
  end

  assign count_d          = count_base + CountW'(stored);
  assign lower_d          = lower_base + BandCountW'(lower_stored);
  assign upper_d          = upper_base + BandCountW'(upper_stored);
  assign budget_refused_d = taken_total_q - stored;

  always_comb begin
    for (int b = 0; b < MemBanks; b++) begin
      logic [BankW-1:0] slot;
      logic [SlotW-1:0] row;
      logic [RankW-1:0] position;
      slot = BankW'(b) - count_base[BankW-1:0];
      row = SlotW'(count_base[CountW-1:BankW]) + SlotW'(BankW'(b) < count_base[BankW-1:0]);
      position = RankW'(slot);
      if (position >= primary_stored + lower_stored) begin
        position = position + lower_skip;
      end
      enable_d[b] = count_valid_i && RankW'(slot) < stored && 32'(row) < MemRows;
      pick_d[b]   = rank_link[BankW'(position)];
      row_d[b]    = RowW'(row);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q          <= '0;
      lower_q          <= '0;
      upper_q          <= '0;
      count_c_q        <= '0;
      budget_refused_q <= '0;
      port_refused_c_q <= '0;
      pick_q           <= '0;
      enable_q         <= '0;
      row_q            <= '0;
    end else begin
      if (count_valid_i) begin
        count_q <= count_d;
        lower_q <= lower_d;
        upper_q <= upper_d;
      end
      count_c_q        <= count_d;
      budget_refused_q <= count_valid_i ? budget_refused_d : '0;
      port_refused_c_q <= count_valid_i ? port_refused_q : '0;
      pick_q           <= pick_d;
      enable_q         <= enable_d;
      row_q            <= row_d;
    end
  end

  // write stage: crossbar mux per bank
  mem_wr_t wr_d[MemBanks];
  mem_wr_t wr_q[MemBanks];

  always_comb begin
    for (int b = 0; b < MemBanks; b++) begin
      stub_t copy;
      copy = copy_i[pick_q[b]];
      if (home_i[pick_q[b]] == region_i) begin
        copy.primary = 1'b1;
        copy.phi[PhiStoredW-1:PhiLocalW] = '0;
      end
      wr_d[b] = '{en: enable_q[b], row: row_q[b], data: copy};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < MemBanks; b++) begin
        wr_q[b] <= '0;
      end
    end else begin
      wr_q <= wr_d;
    end
  end

  assign wr_o = wr_q;

  // refusal totals and the final count
  logic [TruncW-1:0] port_sum, port_acc_q, port_rpt_q;
  logic [TruncW-1:0] budget_sum, budget_acc_q, budget_rpt_q;
  logic [CountW-1:0] count_rpt_q;

  assign port_sum   = (write_first_i ? '0 : port_acc_q) + TruncW'(port_refused_c_q);
  assign budget_sum = (write_first_i ? '0 : budget_acc_q) + TruncW'(budget_refused_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_acc_q   <= '0;
      port_rpt_q   <= '0;
      budget_acc_q <= '0;
      budget_rpt_q <= '0;
      count_rpt_q  <= '0;
    end else if (write_valid_i) begin
      port_acc_q   <= port_sum;
      budget_acc_q <= budget_sum;
      if (write_last_i) begin
        port_rpt_q   <= port_sum;
        budget_rpt_q <= budget_sum;
        count_rpt_q  <= count_c_q;
      end
    end
  end

  assign count_o        = count_rpt_q;
  assign port_trunc_o   = port_rpt_q;
  assign budget_trunc_o = budget_rpt_q;

  // invariants
  logic [RankW-1:0] written;
  logic [RankW-1:0] free_taken;
  logic full;
  logic lower_full;
  logic upper_full;

  assign free_taken = RankW'(PortLimit) - taken_q[ClassPrimary];
  assign full       = count_d == CountW'(MemDepth);
  assign lower_full = full || lower_d == BandCountW'(BandLimit);
  assign upper_full = full || upper_d == BandCountW'(BandLimit);

  always_comb begin
    written = '0;
    for (int b = 0; b < MemBanks; b++) begin
      written = written + RankW'(enable_d[b]);
    end
  end

  `GCT_ASSERT(count_within_budget, count_q <= CountW'(MemDepth))
  `GCT_ASSERT(lower_within_limit, lower_q <= BandCountW'(BandLimit))
  `GCT_ASSERT(upper_within_limit, upper_q <= BandCountW'(BandLimit))
  `GCT_ASSERT(bands_within_count, CountW'(lower_q) + CountW'(upper_q) <= count_q)
  `GCT_ASSERT(
      accept_or_count,
      count_valid_i |-> ReqCountW'(written) + port_refused_q + ReqCountW'(budget_refused_d) == total_q)
  `GCT_ASSERT(written_is_count_step, count_valid_i |-> CountW'(written) == count_d - count_base)
  `GCT_ASSERT(first_cycle_within_budget, count_valid_i && count_first_i |-> budget_refused_d == '0)
  `GCT_ASSERT(taken_within_ports, taken_total_q <= RankW'(PortLimit))
  `GCT_ASSERT(lower_share, taken_q[ClassLower] <= (free_taken + RankW'(1)) >> 1)
  `GCT_ASSERT(upper_share, taken_q[ClassUpper] <= free_taken >> 1)
  `GCT_ASSERT(primary_refused_when_full,
              count_valid_i && primary_stored < taken_q[ClassPrimary] |-> full)
  `GCT_ASSERT(lower_refused_at_limit,
              count_valid_i && lower_stored < taken_q[ClassLower] |-> lower_full)
  `GCT_ASSERT(upper_refused_at_limit,
              count_valid_i && upper_stored < taken_q[ClassUpper] |-> upper_full)

  for (genvar t = 0; t < PortLimit; t++) begin : gen_rank_check
    `GCT_ASSERT(one_link_per_rank, $onehot0(ranked_q[t]))
    `GCT_ASSERT(primary_ranked_first,
                (ranked_d[t] & member_q[ClassPrimary]) != '0 |-> t < 32'(base[ClassLower]))
    `GCT_ASSERT(lower_after_primary,
                (ranked_d[t] & member_q[ClassLower]) != '0 |-> t >= 32'(base[ClassLower]))
    `GCT_ASSERT(lower_before_upper,
                (ranked_d[t] & member_q[ClassLower]) != '0 |-> t < 32'(base[ClassUpper]))
    `GCT_ASSERT(upper_ranked_last,
                (ranked_d[t] & member_q[ClassUpper]) != '0 |-> t >= 32'(base[ClassUpper]))
    `GCT_ASSERT(taken_ranks_filled,
                (ranked_d[t] != '0) == (t < 32'(base[ClassUpper]) + 32'(taken_d[ClassUpper])))
  end

endmodule
