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

    // region of this memory, requests of one arrival cycle and their home flags
    input logic [ RegionW-1:0] region_i,
    input logic [NumLinks-1:0] req_i,
    input logic [NumLinks-1:0] primary_i,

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
  localparam int unsigned SecondaryW = $clog2(SecondaryLimit + 1);
  localparam int unsigned BankW = $clog2(MemBanks);
  localparam int unsigned SlotW = $clog2(MemRows) + 1;
  localparam int unsigned PickW = (NumLinks > 1) ? $clog2(NumLinks) : 1;

  function automatic logic [RankW-1:0] sat_rank(input logic [ReqCountW:0] value);
    return (32'(value) > PortLimit) ? RankW'(PortLimit) : RankW'(value);
  endfunction

  // rank stage 1: prefix counts inside groups of eight links, primary and secondary apart
  logic [NumLinks-1:0] req_q;
  logic [NumLinks-1:0] primary_q;
  logic [NumLinks-1:0][RankW-1:0] local_rank_d, local_rank_q;
  logic [NumGroups-1:0][GroupCountW-1:0] group_primary_d, group_primary_q;
  logic [NumGroups-1:0][GroupCountW-1:0] group_secondary_d, group_secondary_q;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      logic [GroupCountW-1:0] primary_running;
      logic [GroupCountW-1:0] secondary_running;
      primary_running   = '0;
      secondary_running = '0;
      for (int i = g * GroupSize; i < (g + 1) * GroupSize && i < NumLinks; i++) begin
        local_rank_d[i] =
            sat_rank((ReqCountW + 1)'(primary_i[i] ? primary_running : secondary_running));
        primary_running = primary_running + GroupCountW'(req_i[i] && primary_i[i]);
        secondary_running = secondary_running + GroupCountW'(req_i[i] && !primary_i[i]);
      end
      group_primary_d[g]   = primary_running;
      group_secondary_d[g] = secondary_running;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q             <= '0;
      primary_q         <= '0;
      local_rank_q      <= '0;
      group_primary_q   <= '0;
      group_secondary_q <= '0;
    end else begin
      req_q             <= req_i;
      primary_q         <= primary_i;
      local_rank_q      <= local_rank_d;
      group_primary_q   <= group_primary_d;
      group_secondary_q <= group_secondary_d;
    end
  end

  // rank stage 2: group offsets, secondary ranks after the primary total, one-hot rank vectors
  logic [PortLimit-1:0][NumLinks-1:0] ranked_d, ranked_q;
  logic [ReqCountW-1:0] primary_total;
  logic [ReqCountW-1:0] total;
  logic [RankW-1:0] accepted_d, accepted_q;
  logic [RankW-1:0] primary_accepted_d, primary_accepted_q;
  logic [ReqCountW-1:0] port_refused_d, port_refused_q;
  logic [ReqCountW-1:0] total_q;

  always_comb begin
    primary_total = '0;
    for (int g = 0; g < NumGroups; g++) begin
      primary_total = primary_total + ReqCountW'(group_primary_q[g]);
    end
  end

  always_comb begin
    logic [ReqCountW-1:0] primary_offset;
    logic [ReqCountW-1:0] secondary_offset;
    primary_offset   = '0;
    secondary_offset = primary_total;
    ranked_d         = '0;
    for (int g = 0; g < NumGroups; g++) begin
      for (int i = g * GroupSize; i < (g + 1) * GroupSize && i < NumLinks; i++) begin
        logic [RankW-1:0] rank;
        rank = sat_rank((ReqCountW + 1)'(primary_q[i] ? primary_offset : secondary_offset) +
                        (ReqCountW + 1)'(local_rank_q[i]));
        for (int r = 0; r < PortLimit; r++) begin
          ranked_d[r][i] = req_q[i] && 32'(rank) == r;
        end
      end
      primary_offset   = primary_offset + ReqCountW'(group_primary_q[g]);
      secondary_offset = secondary_offset + ReqCountW'(group_secondary_q[g]);
    end
    total = secondary_offset;
  end

  assign accepted_d         = sat_rank((ReqCountW + 1)'(total));
  assign primary_accepted_d = sat_rank((ReqCountW + 1)'(primary_total));
  assign port_refused_d     = total - ReqCountW'(accepted_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranked_q           <= '0;
      accepted_q         <= '0;
      primary_accepted_q <= '0;
      port_refused_q     <= '0;
      total_q            <= '0;
    end else begin
      ranked_q           <= ranked_d;
      accepted_q         <= accepted_d;
      primary_accepted_q <= primary_accepted_d;
      port_refused_q     <= port_refused_d;
      total_q            <= total;
    end
  end

  // count stage: running address, bank rotation and the budget
  // Rank r lands at address count + r, so bank b takes rank (b - count) mod 4 and every
  // stored copy of a cycle finds its bank free. The primary copies hold the low ranks, so
  // the copies that the budget takes are always the first ranks of the cycle.
  logic [CountW-1:0] count_base;
  logic [CountW-1:0] room;
  logic [CountW-1:0] secondary_reach;
  logic [CountW-1:0] stored;
  logic [CountW-1:0] secondary_stored;
  logic [CountW-1:0] count_d, count_q;
  logic [SecondaryW-1:0] secondary_base;
  logic [SecondaryW-1:0] secondary_d, secondary_q;
  logic [RankW-1:0] budget_refused_d, budget_refused_q;
  logic [PortLimit-1:0][PickW-1:0] rank_link;
  logic [MemBanks-1:0][PickW-1:0] pick_d, pick_q;
  logic [MemBanks-1:0] enable_d, enable_q;
  logic [MemBanks-1:0][RowW-1:0] row_d, row_q;
  logic [ReqCountW-1:0] port_refused_c_q;
  logic [CountW-1:0] count_c_q;

  assign count_base     = count_first_i ? '0 : count_q;
  assign secondary_base = count_first_i ? '0 : secondary_q;

  always_comb begin
    for (int r = 0; r < PortLimit; r++) begin
      rank_link[r] = '0;
      for (int l = 0; l < NumLinks; l++) begin
        rank_link[r] = rank_link[r] | (ranked_q[r][l] ? PickW'(l) : '0);
      end
    end
  end

  // stored copies, the least of the port, memory and secondary limits
  always_comb begin
    room = CountW'(MemDepth) - count_base;
    secondary_reach = CountW'(primary_accepted_q) + CountW'(SecondaryLimit) - CountW'(secondary_base);
    stored = CountW'(accepted_q);
    if (secondary_reach < stored) begin
      stored = secondary_reach;
    end
    if (room < stored) begin
      stored = room;
    end
    secondary_stored = (stored > CountW'(primary_accepted_q)) ?
        stored - CountW'(primary_accepted_q) : '0;
  end

  assign count_d          = count_base + stored;
  assign secondary_d      = secondary_base + SecondaryW'(secondary_stored);
  assign budget_refused_d = RankW'(CountW'(accepted_q) - stored);

  always_comb begin
    for (int b = 0; b < MemBanks; b++) begin
      logic [BankW-1:0] rank;
      logic [SlotW-1:0] row;
      rank = BankW'(b) - count_base[BankW-1:0];
      row  = SlotW'(count_base[CountW-1:BankW]) + SlotW'(BankW'(b) < count_base[BankW-1:0]);
      enable_d[b] = count_valid_i && CountW'(rank) < stored && 32'(row) < MemRows;
      pick_d[b]   = rank_link[rank];
      row_d[b]    = RowW'(row);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q          <= '0;
      secondary_q      <= '0;
      count_c_q        <= '0;
      budget_refused_q <= '0;
      port_refused_c_q <= '0;
      pick_q           <= '0;
      enable_q         <= '0;
      row_q            <= '0;
    end else begin
      if (count_valid_i) begin
        count_q     <= count_d;
        secondary_q <= secondary_d;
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
  logic at_limit;

  assign at_limit = secondary_d == SecondaryW'(SecondaryLimit);

  always_comb begin
    written = '0;
    for (int b = 0; b < MemBanks; b++) begin
      written = written + RankW'(enable_d[b]);
    end
  end

  `GCT_ASSERT(count_within_budget, count_q <= CountW'(MemDepth))
  `GCT_ASSERT(secondary_within_limit, secondary_q <= SecondaryW'(SecondaryLimit))
  `GCT_ASSERT(secondary_within_count, CountW'(secondary_q) <= count_q)
  `GCT_ASSERT(
      accept_or_count,
      count_valid_i |-> ReqCountW'(written) + port_refused_q + ReqCountW'(budget_refused_d) == total_q)
  `GCT_ASSERT(written_is_count_step, count_valid_i |-> CountW'(written) == count_d - count_base)
  `GCT_ASSERT(secondary_is_count_step,
              count_valid_i |-> secondary_stored == CountW'(secondary_d - secondary_base))
  `GCT_ASSERT(
      primary_refused_when_full,
      count_valid_i && stored < CountW'(primary_accepted_q) |-> count_d == CountW'(MemDepth))
  `GCT_ASSERT(budget_refused_at_limit,
              count_valid_i && budget_refused_d != '0 |-> count_d == CountW'(MemDepth) || at_limit)
  `GCT_ASSERT(primary_within_accepted, primary_accepted_q <= accepted_q)

  for (genvar r = 0; r < PortLimit; r++) begin : gen_rank_check
    `GCT_ASSERT(one_link_per_rank, $onehot0(ranked_q[r]))
    `GCT_ASSERT(primary_ranked_first,
                ranked_d[r] != '0 |-> ((ranked_d[r] & primary_q) != '0) == (r < primary_total))
  end

endmodule
